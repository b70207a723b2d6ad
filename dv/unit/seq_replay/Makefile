# Unit test of the replay unit and the receive sequencer, back to back over
# lossy channels, on fixed seeds.

include ../../../tools/flow.mk

SEQ_BUILD = $(BUILD_DIR)/replay/unit
SEQ_LIST = dv/unit/seq_replay/seq_replay.f
SEEDS ?= 1 2 3
PHASE_LEN ?= 2000
VERILATOR ?= verilator
VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4

# Extra Verilator flags and a per-run argument, $(call VL_COV_RUN,NAME), set by the coverage target.
VL_COV_FLAGS ?=
VL_COV_RUN ?=

seq_args = -f $(SEQ_LIST) --top tb +phase_len=$(PHASE_LEN)
# The small build takes four shares a slot at x4, and its receiver moves each
# flit as four beats.
small_args = +define+SEQ_LANES=4 +shares=4

.PHONY: test test-sim test-verilator lint

test: test-sim test-verilator

# Each seed runs once from reset values and once from a random register state.
# One more run takes two shares per slot (the large build at x8), so the
# share index is not always zero. The small build runs at x4, x2 and x1
# (4, 8 and 16 shares per slot).
test-sim:
	@st=0; \
	$(call check,seq_replay-shares2-1,$(call sim_run,seq_replay-shares2-1,1,$(seq_args) +shares=2)) \
	$(foreach shares,4 8 16,$(call check,seq_replay-small-shares$(shares)-1,$(call sim_run,seq_replay-small-shares$(shares)-1,1,$(seq_args) +define+SEQ_LANES=4 +shares=$(shares)))) \
	$(foreach seed,$(SEEDS), \
	  $(call check,seq_replay-sim-$(seed),$(call sim_run,seq_replay-sim-$(seed),$(seed),$(seq_args))) \
	  $(call check,seq_replay-random-replay-$(seed),$(call sim_run,seq_replay-random-replay-$(seed),$(seed),$(seq_args) $(call sim_random_start,$(seed),rgl_replay))) \
	  $(call check,seq_replay-random-sequencer-$(seed),$(call sim_run,seq_replay-random-sequencer-$(seed),$(seed),$(seq_args) $(call sim_random_start,$(seed),rgl_rx_sequencer))) \
	  $(call check,seq_replay-lanes4-sim-$(seed),$(call sim_run,seq_replay-lanes4-sim-$(seed),$(seed),$(seq_args) $(small_args))) \
	  $(call check,seq_replay-lanes4-random-sequencer-$(seed),$(call sim_run,seq_replay-lanes4-random-sequencer-$(seed),$(seed),$(seq_args) $(small_args) $(call sim_random_start,$(seed),rgl_rx_sequencer)))) \
	exit $$st

test-verilator:
	@st=0; \
	$(call check,seq_replay-verilator-build,cd $(ROOT) && mkdir -p $(SEQ_BUILD) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) -f $(SEQ_LIST) --top-module tb -Mdir $(SEQ_BUILD)/verilator -o vtb) \
	$(foreach seed,$(SEEDS),$(call check,seq_replay-verilator-$(seed),cd $(ROOT) && $(SEQ_BUILD)/verilator/vtb +verilator+seed+$(seed) +phase_len=$(PHASE_LEN) $(call VL_COV_RUN,seq_replay-$(seed)) && grep -q '^PASS' $(LOG_DIR)/seq_replay-verilator-$(seed).log)) \
	$(call check,seq_replay-lanes4-verilator-build,cd $(ROOT) && mkdir -p $(SEQ_BUILD) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) +define+SEQ_LANES=4 -f $(SEQ_LIST) --top-module tb -Mdir $(SEQ_BUILD)/verilator_lanes4 -o vtb) \
	$(foreach seed,$(SEEDS),$(call check,seq_replay-lanes4-verilator-$(seed),cd $(ROOT) && $(SEQ_BUILD)/verilator_lanes4/vtb +verilator+seed+$(seed) +phase_len=$(PHASE_LEN) +shares=4 $(call VL_COV_RUN,seq_replay-lanes4-$(seed)) && grep -q '^PASS' $(LOG_DIR)/seq_replay-lanes4-verilator-$(seed).log)) \
	exit $$st

lint:
	@st=0; \
	$(foreach lanes,16 4,$(call check,replay-lint-lanes$(lanes),cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl rtl/rgl_replay.v rtl/rgl_ram_1rw.v --top-module rgl_replay -GLANES=$(lanes)) \
	  $(call check,sequencer-lint-lanes$(lanes),cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl rtl/rgl_rx_sequencer.v rtl/rgl_hold_buffer.v rtl/rgl_hold_beat_buffer.v rtl/rgl_ram_1rw.v --top-module rgl_rx_sequencer -GLANES=$(lanes))) \
	exit $$st
