# MUTANT PROOFS
# Rows of dv/mutants/mutants.tsv that survive their tests and are proved
# equivalent to the design, each on its unit at every build (check
# mutant-proof-ROW-LANES). A row with dv/mutants/proofs/rowROW.eqy is proved
# by eqy with the matches and strategies there, and MUTANT_PROOF_ROW names
# its unit. Any other row is proved by a one-step induction on a SAT miter:
# MUTANT_PROOF_ROW names the unit and the registers that may differ, and
# dv/mutants/proofs/rowROW.lemma says when they may. A proof that fails, ends
# unknown or undecided, or runs past MUTANT_PROOF_TIMEOUT fails.
MUTANT_PROOF_ROWS = 1 3 13 26
MUTANT_PROOF_1 = rgl_flow_control --differ st1_pools_reg st2_pools_reg
MUTANT_PROOF_3 = rgl_rx_sequencer --differ shown_r3_reg shown_r4_reg
MUTANT_PROOF_13 = rgl_lane_stripe --differ beat_reg
MUTANT_PROOF_26 = rgl_flow_control
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_PROOF_JOBS ?= 2
MUTANT_PROOF_EQY_JOBS ?= $(shell nproc)
MUTANT_PROOF_DIR = $(BUILD_DIR)/mutant-proofs

# $(call mutant_proof_cmd,ROW,LANES)
mutant_proof_run = $(if $(wildcard $(ROOT)/dv/mutants/proofs/row$(1).eqy), \
  dv/mutants/proofs/prove.sh $(1) $(2) $(MUTANT_PROOF_DIR)/row$(1)-$(2) $(MUTANT_PROOF_EQY_JOBS) $(MUTANT_PROOF_$(1)), \
  python3 dv/mutants/proofs/miter.py $(1) $(MUTANT_PROOF_$(1)) --lanes $(2) --work $(MUTANT_PROOF_DIR)/row$(1)-$(2))
mutant_proof_cmd = cd $(ROOT) && timeout $(MUTANT_PROOF_TIMEOUT) $(call mutant_proof_run,$(1),$(2)); \
  rc=$$?; [ $$rc -ne 124 ] || echo "wall-clock timeout after $(MUTANT_PROOF_TIMEOUT) s"; [ $$rc -eq 0 ]

# The eqy proofs run one after another, each with its own jobs, after the
# miter proofs, which run side by side.
MUTANT_PROOF_CHECKS = $(foreach r,$(MUTANT_PROOF_ROWS),$(foreach b,$(BUILDS),mutant-proof-$(r)-$(b)))
MUTANT_PROOF_EQY = $(foreach c,$(MUTANT_PROOF_CHECKS),$(if $(wildcard $(ROOT)/dv/mutants/proofs/row$(word 3,$(subst -, ,$(c))).eqy),$(c)))
MUTANT_PROOF_MITER = $(filter-out $(MUTANT_PROOF_EQY),$(MUTANT_PROOF_CHECKS))
.PHONY: mutant-proofs
mutant-proofs:
	@st=0; mkdir -p $(LOG_DIR); rm -f $(MUTANT_PROOF_CHECKS:%=$(LOG_DIR)/%.out); \
	printf '%s\n' $(MUTANT_PROOF_MITER) | xargs -P $(MUTANT_PROOF_JOBS) -I{} \
	  sh -c '$(MAKE) --no-print-directory {} >$(LOG_DIR)/{}.out 2>&1'; \
	for c in $(MUTANT_PROOF_EQY); do $(MAKE) --no-print-directory $$c >$(LOG_DIR)/$$c.out 2>&1; done; \
	for c in $(MUTANT_PROOF_CHECKS); do \
	  if [ -s $(LOG_DIR)/$$c.out ]; then cat $(LOG_DIR)/$$c.out; else echo "FAIL $$c"; echo "  no result"; st=1; fi; \
	  grep -q '^FAIL ' $(LOG_DIR)/$$c.out 2>/dev/null && st=1; \
	done; \
	exit $$st

mutant-proof-%:
	@st=0; $(call check,mutant-proof-$*,$(call mutant_proof_cmd,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)))) exit $$st
