# Layout settings of rgl_link for OpenROAD-flow-scripts on ASAP7. The flow
# starts from the synthesized netlist (SYNTH_NETLIST_FILES, given by the
# caller) and this folder's constraints.
SYN_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = rgl_link
export DESIGN_NICKNAME = rgl_link
export VERILOG_FILES = $(filter-out +incdir+%,$(addprefix $(SYN_HOME)/../,$(shell sed -e 's://.*::' $(SYN_HOME)/../rtl/rgl_link.f)))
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
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
