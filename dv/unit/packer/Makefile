# Unit test of the transmit packer on fixed seeds, large and small build.

include ../../../tools/flow.mk

PACKER_BUILD = $(BUILD_DIR)/packer
PACKER_LIST = dv/unit/packer/packer.f
SEEDS ?= 1 2 3
LANE_BUILDS ?= 16 4
PHASE_LEN ?= 4000
VERILATOR ?= verilator
VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4

# Extra Verilator flags and a per-run argument, $(call VL_COV_RUN,NAME), set by the coverage target.
VL_COV_FLAGS ?=
VL_COV_RUN ?=

packer_args = -f $(PACKER_LIST) --top tb +define+PACKER_LANES=$(1) +phase_len=$(PHASE_LEN)

.PHONY: test test-sim test-verilator lint

test: test-sim test-verilator

# Each seed runs once from reset values and once from a random register state.
test-sim:
	@st=0; \
	$(foreach lanes,$(LANE_BUILDS),$(foreach seed,$(SEEDS), \
	  $(call check,packer-lanes$(lanes)-sim-$(seed),$(call sim_run,packer-lanes$(lanes)-sim-$(seed),$(seed),$(call packer_args,$(lanes)))) \
	  $(call check,packer-lanes$(lanes)-random-$(seed),$(call sim_run,packer-lanes$(lanes)-random-$(seed),$(seed),$(call packer_args,$(lanes)) $(call sim_random_start,$(seed),rgl_tx_packer))))) \
	exit $$st

test-verilator:
	@st=0; \
	$(foreach lanes,$(LANE_BUILDS), \
	  $(call check,packer-lanes$(lanes)-verilator-build,cd $(ROOT) && mkdir -p $(PACKER_BUILD) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) +define+PACKER_LANES=$(lanes) -f $(PACKER_LIST) --top-module tb -Mdir $(PACKER_BUILD)/verilator$(lanes) -o vtb) \
	  $(foreach seed,$(SEEDS),$(call check,packer-lanes$(lanes)-verilator-$(seed),cd $(ROOT) && $(PACKER_BUILD)/verilator$(lanes)/vtb +verilator+seed+$(seed) +phase_len=$(PHASE_LEN) $(call VL_COV_RUN,packer-lanes$(lanes)-$(seed)) && grep -q '^PASS' $(LOG_DIR)/packer-lanes$(lanes)-verilator-$(seed).log))) \
	exit $$st

lint:
	@st=0; \
	$(foreach lanes,$(LANE_BUILDS),$(call check,packer-lint-lanes$(lanes),cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl rtl/rgl_tx_packer.v --top-module rgl_tx_packer -GLANES=$(lanes))) \
	exit $$st
