# Two-end test of flow control, width control, lane striper and registers on fixed seeds, large and small build.

include ../../../tools/flow.mk

CTRL_LIST = dv/unit/ctrl/ctrl.f
CTRL_BUILD = $(BUILD_DIR)/ctrlpair
CTRL_SEEDS ?= 1
LANE_BUILDS ?= 16 4
CTRL_TESTS_16 ?= init_long_delay init_lost_heard init_timeout reset_one_end credits \
  l0p_change l0p_abandon l0p_crossing l0p_corrupt l0p_retrain \
  l0p_lead l0p_late_ack l0p_long_delay l0p_old_epoch l0p_wrap l0p_link_loss
# To keep the target near its time budget, the small build runs only l0p_late_ack of the tests
# added last in the simulator. The faster Verilator runs take every test of both builds.
CTRL_TESTS_4 ?= $(filter-out l0p_lead l0p_long_delay l0p_old_epoch l0p_wrap l0p_link_loss, \
  $(CTRL_TESTS_16))
VERILATOR_TESTS_16 ?= $(CTRL_TESTS_16)
VERILATOR_TESTS_4 ?= $(CTRL_TESTS_16)

VERILATOR ?= verilator
VERILATOR_FLAGS ?= --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -j 4

# Extra Verilator flags and a per-run argument, $(call VL_COV_RUN,NAME), set by the coverage target.
VL_COV_FLAGS ?=
VL_COV_RUN ?=

ctrl_defines = +define+CTRL_LANES=$(1)
ctrl_args = -f $(CTRL_LIST) --top tb $(call ctrl_defines,$(1)) +test=$(2) +seed=$(3) \
  $(call sim_random_start,$(3),ctrl_end)

.PHONY: test test-sim test-verilator

# Both parts run even when one fails.
test:
	@st=0; $(MAKE) --no-print-directory test-sim || st=1; \
	$(MAKE) --no-print-directory test-verilator || st=1; \
	exit $$st

# SIMULATOR RUNS
# Each run of test-sim as TEST:LANES. SIM_FIRST moves the runs it names to the
# front and leaves the others in list order, so every run still takes place.
# The mutant runs name the run that killed the mutant before, since a run
# stops at its first failed check there.
SIM_FIRST ?=
SIM_RUNS = $(foreach lanes,$(LANE_BUILDS),$(foreach t,$(CTRL_TESTS_$(lanes)),$(t):$(lanes)))
SIM_ORDER = $(foreach run,$(SIM_FIRST),$(filter $(run),$(SIM_RUNS))) $(filter-out $(SIM_FIRST),$(SIM_RUNS))
ctrl_sim_check = $(call check,ctrl-$(1)-lanes$(2)-$(3),$(call sim_run,ctrl-$(1)-lanes$(2)-$(3),$(3),$(call ctrl_args,$(2),$(1),$(3))))

# Both ends start from a random state drawn from the seed.
test-sim:
	@st=0; \
	$(foreach run,$(SIM_ORDER),$(foreach seed,$(CTRL_SEEDS), \
	  $(call ctrl_sim_check,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(seed)))) \
	exit $$st

# The same testbench under Verilator, for coverage later.
test-verilator:
	@st=0; \
	$(foreach lanes,$(LANE_BUILDS), \
	  $(call check,ctrl-lanes$(lanes)-verilator-build,cd $(ROOT) && mkdir -p $(CTRL_BUILD)/verilator$(lanes) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) $(call ctrl_defines,$(lanes)) -f $(CTRL_LIST) --top-module tb -Mdir $(CTRL_BUILD)/verilator$(lanes) -o vtb) \
	  $(foreach t,$(VERILATOR_TESTS_$(lanes)),$(call check,ctrl-$(t)-lanes$(lanes)-verilator,cd $(ROOT) && $(CTRL_BUILD)/verilator$(lanes)/vtb +verilator+seed+1 +verilator+error+limit+1000 +test=$(t) +seed=1 $(call VL_COV_RUN,ctrl-$(t)-lanes$(lanes)) && grep -q '^PASS ctrl' $(LOG_DIR)/ctrl-$(t)-lanes$(lanes)-verilator.log))) \
	exit $$st
