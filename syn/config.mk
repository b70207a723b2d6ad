# Layout settings of rgl_link for OpenROAD-flow-scripts on ASAP7. The flow
# starts from the synthesized netlist (SYNTH_NETLIST_FILES, given by the
# caller) and this folder's constraints. DESIGN_NAME picks the module that is
# laid out: the whole link, or one unit that synthesis kept as a module.
SYN_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME ?= rgl_link
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(SYN_HOME)/../,$(filter-out +incdir+%,$(shell sed -e 's://.*::' $(SYN_HOME)/../rtl/rgl_link.f)))
export VERILOG_INCLUDE_DIRS = $(SYN_HOME)/../rtl
export SDC_FILE = $(SYN_HOME)/rgl_link.sdc

# MACROS
# Replay rows, hold buffer and receive ring are 256-deep RAMs on the large
# build and 64-deep ones on the small build.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fakeram.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
# Units with wide ports have more pins than every second track of a die sized
# by its cells holds, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# The large build's CRC and parity trees, and its formatter's crossbar of 64
# entries into 64 slots, need more routing than a die at 45% holds: global
# routing of the transmit protection ended with 73% of the die above
# capacity, up to 134%, with the placer already at its densest, and that of
# the formatter with 93.7% of all tracks used and edges still short. The die
# is made half as large again, and the lower density spreads the cells over
# it.
ifeq ($(FLOW_VARIANT),lanes16)
ifneq ($(filter $(DESIGN_NAME),rgl_tx_protect rgl_rx_format),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40
endif
endif

# TIMING REPAIR
# Every failing end is repaired, not only the worst share of them.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 5

# HOOKS
# Pins move up to M6 and M7 only where M4 and M5 cannot hold them
# (pin_layers.tcl). The reset is timed from clock tree synthesis on
# (rgl_link.sdc), and the final report leaves a summary for layout_report.sh.
export PRE_IO_PLACEMENT_TCL = $(SYN_HOME)/pin_layers.tcl
export PRE_CTS_TCL = $(SYN_HOME)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/layout_summary.tcl
