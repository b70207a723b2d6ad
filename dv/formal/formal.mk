# FORMAL
# Every dv/formal/NAME.sby is one proof (check formal-NAME), run by SymbiYosys
# from the root folder with its work folder in build/formal/NAME. The proofs
# run side by side, FORMAL_JOBS at a time, and report in list order. Only a
# proof that ends PASS passes: a failed, undecided or timed-out proof is FAIL.
# The replay_* proofs, all but replay_timer, form a chain in which each assumes
# what the ones before it prove (doc/test_plan.rst), so the chain holds only
# when all of them pass. The replay_timer proof assumes none of them.
FORMAL_PROOFS = $(sort $(basename $(notdir $(wildcard $(ROOT)/dv/formal/*.sby))))
FORMAL_DIR = $(BUILD_DIR)/formal
# Two at a time, because CI runs the proofs beside the tests: with every proof
# at once the replay store proof's induction, about 5 CPU-minutes, was starved
# past its limit on a loaded 8-core machine.
FORMAL_JOBS ?= 2
# a wall-clock limit, wide because the proofs share the machine with the tests
FORMAL_TIMEOUT ?= 2400
formal_cmd = cd $(ROOT) && rm -rf $(FORMAL_DIR)/$(1) && \
  timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$(1) dv/formal/$(1).sby; \
  rc=$$?; [ $$rc -ne 124 ] || echo "wall-clock timeout after $(FORMAL_TIMEOUT) s"; \
  [ $$rc -eq 0 ] && grep -q '^PASS' $(FORMAL_DIR)/$(1)/status

FORMAL_CHECKS = $(addprefix formal-,$(FORMAL_PROOFS))
.PHONY: formal
formal:
	@st=0; $(if $(FORMAL_PROOFS),,echo "FAIL formal"; echo "  no proof in dv/formal"; st=1;) \
	$(call side_by_side,$(FORMAL_CHECKS),$(FORMAL_CHECKS),$(FORMAL_JOBS)) exit $$st

formal-%:
	@st=0; $(call check,formal-$*,$(call formal_cmd,$*)) exit $$st
