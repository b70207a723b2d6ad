include ../../../tools/flow.mk

FEC_BUILD = $(BUILD_DIR)/fec
FEC_LIST = dv/unit/fec/fec.f
VECTORS = dv/tests/cases/fec
SEEDS ?= 1 2 3
LANE_BUILDS ?= 16 4
# The flit harness drives whole flits, which only the large build's units take.
# On the small build both units work in beats and are tested by the beat
# harness below (the receive unit through rgl_rx_fec) and at the top level.
SIM_LANES ?= 16
VERILATOR ?= verilator
VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4

# Extra Verilator flags and a per-run argument, $(call VL_COV_RUN,NAME), set by the coverage target.
VL_COV_FLAGS ?=
VL_COV_RUN ?=
DUTS = rgl_tx_protect rgl_rx_fec
FEC_RTL = rtl/rgl_crc64_bytes.v rtl/rgl_rs_parity.v rtl/rgl_rs_correct.v \
  rtl/rgl_rs_beat_remainder.v rtl/rgl_tx_beat_protect.v
# the receive unit holds the flit datapath of the large build and the beat FEC of the small one
RX_FEC_RTL = rtl/rgl_rx_flit_fec.v rtl/rgl_rs_beat_syndrome.v rtl/rgl_rs_beat_correct.v \
  rtl/rgl_rx_beat_crc_term.v rtl/rgl_rx_beat_fec.v

# The small build's 64-byte beat datapath, tested and linted as its own tops.
BEAT_LIST = dv/unit/fec/fec_beat.f
BEAT_LANES = 4
BEAT_DUTS = rgl_tx_beat_protect rgl_rx_beat_fec
BEAT_RTL = rtl/rgl_crc64_bytes.v rtl/rgl_rs_beat_syndrome.v rtl/rgl_rs_beat_remainder.v \
  rtl/rgl_rs_beat_correct.v rtl/rgl_rx_beat_crc_term.v

sim_args = -f $(FEC_LIST) --top tb +define+FEC_LANES=$(1) +vectors=$(VECTORS) \
  $(foreach dut,$(DUTS),$(call sim_random_start,$(2),$(dut)))
beat_sim_args = -f $(BEAT_LIST) --top tb_beat +vectors=$(VECTORS) \
  $(foreach dut,$(BEAT_DUTS),$(call sim_random_start,$(1),$(dut)))

.PHONY: test test-sim test-verilator lint vectors

test: test-sim test-verilator

# Every run starts both units from a random register state drawn from its seed.
test-sim:
	@st=0; \
	$(foreach lanes,$(SIM_LANES),$(foreach seed,$(SEEDS), \
	  $(call check,fec-x$(lanes)-sim-$(seed),$(call sim_run,fec-x$(lanes)-sim-$(seed),$(seed),$(call sim_args,$(lanes),$(seed)))))) \
	$(foreach seed,$(SEEDS), \
	  $(call check,fec-beat-sim-$(seed),$(call sim_run,fec-beat-sim-$(seed),$(seed),$(call beat_sim_args,$(seed))))) \
	exit $$st

test-verilator:
	@st=0; \
	$(foreach lanes,$(SIM_LANES), \
	  $(call check,fec-x$(lanes)-verilator-build,cd $(ROOT) && mkdir -p $(FEC_BUILD) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) +define+FEC_LANES=$(lanes) -f $(FEC_LIST) --top-module tb -Mdir $(FEC_BUILD)/verilator_x$(lanes) -o vtb) \
	  $(foreach seed,$(SEEDS),$(call check,fec-x$(lanes)-verilator-$(seed),cd $(ROOT) && $(FEC_BUILD)/verilator_x$(lanes)/vtb +verilator+seed+$(seed) +vectors=$(VECTORS) $(call VL_COV_RUN,fec-x$(lanes)-$(seed)) && grep -q '^PASS' $(LOG_DIR)/fec-x$(lanes)-verilator-$(seed).log))) \
	$(call check,fec-beat-verilator-build,cd $(ROOT) && mkdir -p $(FEC_BUILD) && $(VERILATOR) $(VERILATOR_FLAGS) $(VL_COV_FLAGS) -f $(BEAT_LIST) --top-module tb_beat -Mdir $(FEC_BUILD)/verilator_beat -o vtb) \
	$(foreach seed,$(SEEDS),$(call check,fec-beat-verilator-$(seed),cd $(ROOT) && $(FEC_BUILD)/verilator_beat/vtb +verilator+seed+$(seed) +vectors=$(VECTORS) $(call VL_COV_RUN,fec-beat-$(seed)) && grep -q '^PASS' $(LOG_DIR)/fec-beat-verilator-$(seed).log)) \
	exit $$st

lint:
	@st=0; \
	$(foreach lanes,$(LANE_BUILDS),$(foreach dut,$(DUTS), \
	  $(call check,fec-x$(lanes)-lint-$(dut),cd $(ROOT) && $(VERILATOR) --lint-only -Wall --default-language 1364-2005 -Irtl -GLANES=$(lanes) dv/lint/waivers.vlt $(FEC_RTL) $(if $(filter rgl_rx_fec,$(dut)),$(RX_FEC_RTL)) rtl/$(dut).v --top-module $(dut)))) \
	$(foreach dut,$(BEAT_DUTS), \
	  $(call check,fec-beat-lint-$(dut),cd $(ROOT) && $(VERILATOR) --lint-only -Wall --default-language 1364-2005 -Irtl -GLANES=$(BEAT_LANES) dv/lint/waivers.vlt $(BEAT_RTL) rtl/$(dut).v --top-module $(dut)) \
	  $(call check,fec-beat-slang-$(dut),cd $(ROOT) && slang --std 1364-2005 -Wextra -Werror -Irtl --top $(dut) -G LANES=$(BEAT_LANES) $(BEAT_RTL) rtl/$(dut).v)) \
	exit $$st

vectors:
	cd $(ROOT) && python3 dv/scripts/gen_fec_vectors.py --seed 1
