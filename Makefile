include tools/flow.mk

# BUILDS
# LANES=16 is the large build and always checked. The small build (LANES=4)
# joins lint and elab with SMALL_BUILD=1 once its RTL elaborates; the large
# build is brought up first, and until then the small one would only repeat
# a known failure.
SMALL_BUILD ?= 0
BUILDS = $(strip 16 $(if $(filter 1,$(SMALL_BUILD)),4))

# TESTS
# Every folder dv/unit/NAME/ holds a Makefile whose target test runs that
# unit's tests (check unit-NAME). TOP_TESTS are run by dv/tb one at a time
# (check top-NAME), each on TOP_SEED; the names follow the test plan.
UNIT_TESTS = $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
TOP_TESTS ?= clean_traffic latency rx_rate reset_a_mid_traffic reset_b_mid_traffic apb_after_reset
TOP_SEED ?= 1

# KNOWN_FAIL lists checks (such as top-latency) that fail for a known issue.
# They still run and print KNOWN NAME instead of FAIL NAME, and do not fail
# the target. A listed check that passes prints PASS as usual.
KNOWN_FAIL ?=
export KNOWN_FAIL

# MUTANTS
# Units whose rows of dv/mutants/mutants.tsv run; a unit joins once its own
# tests pass.
MUTANT_UNITS ?= tx_packer tx_protect replay lane_stripe width_ctrl rx_fec rx_sequencer rx_unpacker flow_control regs
MUTANT_JOBS ?= $(shell nproc)

# LINT
# Waivers of slang warnings, each with its reason.
SLANG_WAIVERS =
verilator_lint = cd $(ROOT) && verilator --lint-only -Wall --default-language 1364-2005 \
  --top-module $(TOP) -GLANES=$(1) dv/lint/waivers.vlt $(RTL_SOURCES)
slang_lint = cd $(ROOT) && slang --std 1364-2005 -Wextra -Werror $(SLANG_WAIVERS) \
  --top $(TOP) -G LANES=$(1) $(RTL_SOURCES)

.DEFAULT_GOAL := help
.PHONY: help lint test elab model synth mutants clean rtl-build

help:
	@echo "make lint      Verilator and slang on each build ($(BUILDS))"
	@echo "make test      unit tests ($(or $(UNIT_TESTS),none found)) and top-level tests ($(TOP_TESTS))"
	@echo "make elab      synthesis reads each build and refuses latches, loops and bad nets"
	@echo "make model     the protocol models (not in CI)"
	@echo "make synth     synthesis of the large build, reports in build/synth, and its equivalence"
	@echo "make mutants   mutants of the units in MUTANT_UNITS ($(or $(MUTANT_UNITS),none))"
	@echo "make clean     remove build/"
	@echo "Each check prints PASS, FAIL or KNOWN and its name; logs are in build/logs."

lint:
	@st=0; \
	$(foreach b,$(BUILDS),$(call check,verilator-$(b),$(call verilator_lint,$(b))) \
	  $(call check,slang-$(b),$(call slang_lint,$(b)))) \
	exit $$st

test:
	@st=0; \
	$(if $(UNIT_TESTS),,echo "FAIL unit-tests"; echo "  no folder in dv/unit"; st=1;) \
	$(foreach u,$(UNIT_TESTS),$(call check,unit-$(u),$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$(u) test)) \
	$(foreach t,$(TOP_TESTS),$(call check,top-$(t),$(call top_test,$(t),$(TOP_SEED)))) \
	exit $$st

unit-%:
	@st=0; $(call check,unit-$*,$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test) exit $$st

# a unit's tests under the simulator alone, as the mutants run them
usim-%:
	@st=0; $(call check,usim-$*,$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test-sim) exit $$st

top-%:
	@st=0; $(call check,top-$*,$(call top_test,$*,$(TOP_SEED))) exit $$st

elab:
	@st=0; $(foreach b,$(BUILDS),$(call check,elab-$(b),$(call elab_cmd,$(b)))) exit $$st

model:
	@st=0; $(call check,model,$(MAKE) --no-print-directory -C $(ROOT)/model) exit $$st

synth:
	@st=0; $(call check,synth-16,$(call synth_cmd,16)) \
	$(call check,equiv-16,$(call equiv_cmd,16)) exit $$st

mutants:
	@dv/mutants/run.sh $(MUTANT_JOBS) $(MUTANT_UNITS)

# the large build compiled by the simulator, to tell a mutant that does not build
rtl-build:
	@st=0; $(call check,rtl-build,$(call sim_build,16)) exit $$st

clean:
	rm -rf $(BUILD_DIR)
