include ../../../tools/flow.mk

FORMATTER_BUILD = $(BUILD_DIR)/formatter
FORMATTER_LIST = dv/unit/formatter/formatter.f
SEEDS ?= 1 2
LANES_LIST ?= 16 4
VERILATOR ?= verilator
VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4

# Extra Verilator flags and a per-run argument, $(call VL_COV_RUN,NAME), set by the coverage target.
VL_COV_FLAGS ?=
VL_COV_RUN ?=
UNPACKER_RTL = rtl/rgl_ram_1rw.v rtl/rgl_rx_parse_prefix.v rtl/rgl_rx_parse_step2.v \
  rtl/rgl_rx_parse_step4.v rtl/rgl_rx_parse_step8.v rtl/rgl_rx_parse_step16.v \
  rtl/rgl_rx_parse_step32.v rtl/rgl_rx_parse_reach.v rtl/rgl_rx_parse_decode.v \
  rtl/rgl_rx_parse_double.v rtl/rgl_rx_parse_chain.v rtl/rgl_rx_parse.v \
  rtl/rgl_rx_beat_prefix.v rtl/rgl_rx_beat_step2.v rtl/rgl_rx_beat_step4.v \
  rtl/rgl_rx_beat_step8.v rtl/rgl_rx_beat_decode.v rtl/rgl_rx_beat_parse.v \
  rtl/rgl_rx_compact.v rtl/rgl_rx_beat_compact.v rtl/rgl_rx_ring_take.v \
  rtl/rgl_rx_ring_shift.v rtl/rgl_rx_ring_merge.v rtl/rgl_rx_ring.v rtl/rgl_rx_credit.v \
  rtl/rgl_rx_slot_scan.v rtl/rgl_rx_format.v rtl/rgl_rx_unpacker.v

.PHONY: test test-sim test-verilator lint

test: test-sim test-verilator

# Both builds, each seed also drawing the unpacker's start state.
test-sim:
	@st=0; \
	$(foreach lanes,$(LANES_LIST),$(foreach seed,$(SEEDS),$(call check,formatter-x$(lanes)-sim-$(seed),$(call sim_run,formatter-x$(lanes)-sim-$(seed),$(seed),-f $(FORMATTER_LIST) --top tb -G LANES=$(lanes) $(call sim_random_start,$(seed),rgl_rx_unpacker))))) \
	exit $$st

test-verilator:
	@st=0; \
	$(foreach lanes,$(LANES_LIST), \
	  $(call check,formatter-x$(lanes)-verilator-build,mkdir -p $(FORMATTER_BUILD)/verilator_x$(lanes) && cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) -GLANES=$(lanes) -f $(FORMATTER_LIST) --top-module tb -Mdir $(FORMATTER_BUILD)/verilator_x$(lanes) -o vtb) \
	  $(foreach seed,$(SEEDS),$(call check,formatter-x$(lanes)-verilator-$(seed),cd $(ROOT) && $(FORMATTER_BUILD)/verilator_x$(lanes)/vtb +verilator+seed+$(seed) $(call VL_COV_RUN,formatter-x$(lanes)-$(seed)) && grep -q '^PASS' $(LOG_DIR)/formatter-x$(lanes)-verilator-$(seed).log))) \
	exit $$st

lint:
	@st=0; \
	$(foreach lanes,$(LANES_LIST),$(call check,formatter-lint-x$(lanes),cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl -GLANES=$(lanes) $(UNPACKER_RTL) --top-module rgl_rx_unpacker)) \
	$(foreach lanes,$(LANES_LIST),$(call check,formatter-lint-macros-x$(lanes),cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl -DRGL_USE_MACROS -GLANES=$(lanes) $(UNPACKER_RTL) dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v --top-module rgl_rx_unpacker)) \
	exit $$st
