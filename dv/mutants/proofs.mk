# MUTANT PROOFS
# Rows of dv/mutants/mutants.tsv that survive their tests and are proved
# equivalent to the design, each on its unit at every build (check
# mutant-proof-ROW-LANES). MUTANT_PROOF_ROW names the unit and the registers
# that may differ, and dv/mutants/proofs/rowROW.lemma says when they may. A
# proof that fails, ends undecided or runs past MUTANT_PROOF_TIMEOUT fails.
MUTANT_PROOF_ROWS = 1 3 13 26
MUTANT_PROOF_1 = rgl_flow_control --differ st1_pools_reg st2_pools_reg
MUTANT_PROOF_3 = rgl_rx_sequencer --differ shown_r3_reg shown_r4_reg
MUTANT_PROOF_13 = rgl_lane_stripe --differ beat_reg
MUTANT_PROOF_26 = rgl_flow_control
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_PROOF_JOBS ?= 2
MUTANT_PROOF_DIR = $(BUILD_DIR)/mutant-proofs

# $(call mutant_proof_cmd,ROW,LANES)
mutant_proof_cmd = cd $(ROOT) && timeout $(MUTANT_PROOF_TIMEOUT) python3 dv/mutants/proofs/miter.py \
  $(1) $(MUTANT_PROOF_$(1)) --lanes $(2) --work $(MUTANT_PROOF_DIR)/row$(1)-$(2); \
  rc=$$?; [ $$rc -ne 124 ] || echo "wall-clock timeout after $(MUTANT_PROOF_TIMEOUT) s"; [ $$rc -eq 0 ]

MUTANT_PROOF_CHECKS = $(foreach r,$(MUTANT_PROOF_ROWS),$(foreach b,$(BUILDS),mutant-proof-$(r)-$(b)))
.PHONY: mutant-proofs
mutant-proofs:
	@st=0; mkdir -p $(LOG_DIR); rm -f $(MUTANT_PROOF_CHECKS:%=$(LOG_DIR)/%.out); \
	printf '%s\n' $(MUTANT_PROOF_CHECKS) | xargs -P $(MUTANT_PROOF_JOBS) -I{} \
	  sh -c '$(MAKE) --no-print-directory {} >$(LOG_DIR)/{}.out 2>&1'; \
	for c in $(MUTANT_PROOF_CHECKS); do \
	  if [ -s $(LOG_DIR)/$$c.out ]; then cat $(LOG_DIR)/$$c.out; else echo "FAIL $$c"; echo "  no result"; st=1; fi; \
	  grep -q '^FAIL ' $(LOG_DIR)/$$c.out 2>/dev/null && st=1; \
	done; \
	exit $$st

mutant-proof-%:
	@st=0; $(call check,mutant-proof-$*,$(call mutant_proof_cmd,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)))) exit $$st
