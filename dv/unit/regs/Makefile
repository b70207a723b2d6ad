include ../../../tools/flow.mk

REGS_LIST = dv/unit/regs/regs.f
REGS_SEEDS ?= 1 2 3
REGS_VL_DIR = $(BUILD_DIR)/unit-regs/verilator

# Extra Verilator flags and a per-run argument, $(call VL_COV_RUN,NAME), set by the coverage target.
VL_COV_FLAGS ?=
VL_COV_RUN ?=

# The same testbench under Verilator, for coverage later.
regs_verilator = cd $(ROOT) && mkdir -p $(REGS_VL_DIR) && verilator --binary --timescale 1ns/1ps --timing --assert -Wno-fatal -Wno-lint \
  -Wno-style $(VL_COV_FLAGS) --top-module tb_regs -Mdir $(REGS_VL_DIR) -f $(REGS_LIST) >/dev/null && \
  $(REGS_VL_DIR)/Vtb_regs +verilator+seed+$(1) $(call VL_COV_RUN,regs-$(1))

.PHONY: test test-sim test-verilator test-header
test:
	@st=0; $(MAKE) --no-print-directory test-sim || st=1; \
	$(MAKE) --no-print-directory test-verilator || st=1; \
	exit $$st

# The header check needs no simulator but runs here too, so that make test includes it.
test-sim:
	@st=0; \
	$(foreach s,$(REGS_SEEDS),$(call check,regs-sim-$(s),$(call sim_run,regs-$(s),$(s),-f $(REGS_LIST) --top tb_regs $(call sim_random_start,$(s),rgl_regs)))) \
	$(call check,regs-header,cd $(ROOT) && python3 dv/unit/regs/header_check.py) \
	exit $$st

test-verilator:
	@st=0; $(call check,regs-verilator,$(call regs_verilator,1)) exit $$st

# The software header compiled, and its offsets, bits and reset values compared with the RTL's.
test-header:
	@st=0; $(call check,regs-header,cd $(ROOT) && python3 dv/unit/regs/header_check.py) exit $$st
