# MUTANT PROOFS
# Rows of dv/mutants/mutants.tsv that survive their tests and are proved
# equivalent to the design by eqy, each on its unit at every build (check
# mutant-proof-ROW-LANES), with the matches, partitions and strategies of
# dv/mutants/proofs/rowROW.eqy. MUTANT_PROOF_ROW names the unit and the
# modules kept as boxes. Each check also runs the row's control from
# dv/mutants/proofs/controls.tsv, which the proof set-up must reject. A proof
# that fails, ends unknown or runs past MUTANT_PROOF_TIMEOUT fails, and so
# does a control that is not rejected.
MUTANT_PROOF_ROWS = 1 3 13 26
MUTANT_PROOF_1 = rgl_flow_control
MUTANT_PROOF_3 = rgl_rx_sequencer rgl_hold_buffer rgl_hold_beat_buffer
MUTANT_PROOF_13 = rgl_lane_stripe
MUTANT_PROOF_26 = rgl_flow_control
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_PROOF_EQY_JOBS ?= 2
MUTANT_PROOF_DIR = $(BUILD_DIR)/mutant-proofs

# $(call mutant_proof_cmd,ROW,LANES)
mutant_proof_cmd = cd $(ROOT) && timeout $(MUTANT_PROOF_TIMEOUT) dv/mutants/proofs/prove.sh $(1) $(2) \
  $(MUTANT_PROOF_DIR)/row$(1)-$(2) $(MUTANT_PROOF_EQY_JOBS) $(MUTANT_PROOF_$(1)); \
  rc=$$?; [ $$rc -ne 124 ] || echo "wall-clock timeout after $(MUTANT_PROOF_TIMEOUT) s"; [ $$rc -eq 0 ]

# The proofs run one after another, each with its own jobs.
MUTANT_PROOF_CHECKS = $(foreach r,$(MUTANT_PROOF_ROWS),$(foreach b,$(BUILDS),mutant-proof-$(r)-$(b)))
.PHONY: mutant-proofs
mutant-proofs:
	@st=0; for c in $(MUTANT_PROOF_CHECKS); do $(MAKE) --no-print-directory $$c || st=1; done; exit $$st

mutant-proof-%:
	@st=0; $(call check,mutant-proof-$*,$(call mutant_proof_cmd,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)))) exit $$st
