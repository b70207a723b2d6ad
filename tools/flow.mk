ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SHELL := /bin/bash

BUILD_DIR ?= $(ROOT)/build
LOG_DIR ?= $(BUILD_DIR)/logs
FLOW_HOME ?= /opt/orfs/flow
ASAP7 = $(FLOW_HOME)/platforms/asap7

# DESIGN
TOP = rgl_link
RTL_LIST = rtl/rgl_link.f
RTL_WORDS = $(shell sed -e 's://.*::' -e 's:#.*::' $(ROOT)/$(RTL_LIST) 2>/dev/null)
RTL_SOURCES = $(filter-out %fakeram%,$(RTL_WORDS))
MACRO_PORTS = $(ASAP7)/verilog/fakeram7_256x256.sv $(ASAP7)/verilog/fakeram7_64x256.sv

# CHECK REPORTING
# $(call check,NAME,COMMAND) prints PASS NAME or FAIL NAME, or KNOWN NAME for
# a failure listed in KNOWN_FAIL, and sets st=1 on FAIL. The output goes to
# $(LOG_DIR)/NAME.log, whose own result lines are shown indented. With
# CHECK_STOP=1 the first FAIL ends the list of checks it stands in; the
# mutant runs use this, as one failed test settles a mutant. The log ends
# with the check's CPU time, user and system, in seconds.
check = mkdir -p $(LOG_DIR); TIMEFORMAT='%U %S'; \
  if { time { ( $(2) ) >$(LOG_DIR)/$(1).log 2>&1; }; } 2>$(LOG_DIR)/$(1).cpu; then r=PASS; \
  elif [ -n "$(filter $(1),$(KNOWN_FAIL))" ]; then r=KNOWN; \
  else r=FAIL; st=1; fi; \
  echo "$$r $(1)"; grep -E '^(PASS|FAIL|KNOWN) ' $(LOG_DIR)/$(1).log | sed 's/^/  /'; \
  [ $$r = PASS ] || { echo "  log $(LOG_DIR)/$(1).log:"; tail -n 5 $(LOG_DIR)/$(1).log | sed 's/^/    /'; }; \
  echo "cpu $$(cat $(LOG_DIR)/$(1).cpu) $(1)" >>$(LOG_DIR)/$(1).log; rm -f $(LOG_DIR)/$(1).cpu; \
  [ "$(CHECK_STOP)" != 1 ] || [ $$r != FAIL ] || exit 1;

# SIMULATOR
SIM = poppy
SIM_FLAGS ?=
# A hang is caught by the testbench's cycle watchdog; this wall-clock limit
# only ends a run that stalls the simulator, and it is wide because a loaded
# machine stretched the longest test past 300 s.
SIM_TIMEOUT ?= 1200
SIM_STATUS_DIR ?= $(BUILD_DIR)/sim

# $(call sim_random_start,SEED,MODULE): every register of MODULE starts at a
# value drawn from SEED
sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# $(call sim_run,NAME,SEED,ARGS) compiles and runs from the root folder. It
# passes only when the run ends by $$finish with no error or failed assertion.
# The status file holds the error count and how the run ended; a killed
# mutant is told by a count above zero.
sim_run = cd $(ROOT) && mkdir -p $(SIM_STATUS_DIR) && rm -f $(SIM_STATUS_DIR)/$(1).status && \
  timeout $(SIM_TIMEOUT) $(SIM) sim $(SIM_FLAGS) --seed $(2) \
    --status $(SIM_STATUS_DIR)/$(1).status --status-ended $(3); \
  rc=$$?; s=$$(tr '\n' ' ' <$(SIM_STATUS_DIR)/$(1).status 2>/dev/null); \
  echo "simulator exit $$rc, status: $$s"; \
  [ $$rc -ne 124 ] || echo "wall-clock timeout after $(SIM_TIMEOUT) s"; \
  [[ $$rc -eq 0 && "$$s" == "ran 0 finish "* ]]

# $(call sim_build,LANES): the RTL alone, compiled by the simulator
sim_build = cd $(ROOT) && $(SIM) elab $(SIM_FLAGS) -f $(RTL_LIST) --top $(TOP) -G LANES=$(1)

# $(call top_test,TEST,SEED): dv/tb runs TEST, chosen by +test=TEST, with
# the design starting from a random state. make test runs one test per core,
# so each simulates on one thread: on more threads a test took some 40% more
# CPU time for the same wall time.
TB_LIST = dv/tb/tb.f
TB_TOP = tb
SIM_TEST_FLAGS ?= --threads 1 --build-threads 1
top_test = $(call sim_run,top-$(1),$(2),$(SIM_TEST_FLAGS) -f $(TB_LIST) --top $(TB_TOP) +test=$(1) $(call sim_random_start,$(2),$(TOP)))
# $(call top_test_small,TEST,SEED): TEST on the small build, the testbench
# built for four lanes
top_test_small = $(call sim_run,small-$(1),$(2),$(SIM_TEST_FLAGS) -f $(TB_LIST) --top $(TB_TOP) +define+TB_LANES=4 +test=$(1) $(call sim_random_start,$(2),$(TOP)))

# ELABORATION
# The macros are trusted port declarations, so their simulation models
# stay out.
ELAB = gatesyn lint --rules chip --no-latches
elab_cmd = cd $(ROOT) && $(ELAB) --top $(TOP) -G LANES=$(1) -D RGL_USE_MACROS \
  $(addprefix --ours ,$(MACRO_PORTS)) --empty-blackboxes $(RTL_SOURCES)

# SYNTHESIS
# Each build in its own folder, $(SYNTH_DIR)/lanesN. Synthesis keeps every unit,
# and the parts of the receive unpacker, as modules, for the equivalence below.
SYNTH = gatesyn
SYNTH_DIR = $(BUILD_DIR)/synth
SYNTH_THREADS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
synth_dir = $(SYNTH_DIR)/lanes$(1)
synth_cmd = cd $(ROOT) && FLOW_HOME=$(FLOW_HOME) $(SYNTH) tools/synth.tcl $(1) $(call synth_dir,$(1)) $(SYNTH_THREADS)

# EQUIVALENCE
# The synthesized netlist against references of the RTL, one job per module that
# synthesis kept and one for the top, each with the other kept modules as boxes
# (tools/equiv.sh). The macros are read from their Liberty files, which give no
# function, so they are compared at their pins; their port declarations only
# serve the references.
EQUIV = eqcheck
EQUIV_DIR = $(BUILD_DIR)/equiv
EQUIV_THREADS ?= $(SYNTH_THREADS)
CELL_LIBS = $(foreach group,SIMPLE AO OA INVBUF SEQ,$(wildcard $(ASAP7)/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
MACRO_LIBS = $(ASAP7)/lib/NLDM/fakeram7_256x256.lib $(ASAP7)/lib/NLDM/fakeram7_64x256.lib
equiv_cmd = cd $(ROOT) && tools/equiv.sh $(1) $(call synth_dir,$(1)) $(EQUIV_DIR)/lanes$(1) $(EQUIV_THREADS) \
  $(CELL_LIBS) -- $(MACRO_LIBS) -- $(MACRO_PORTS) -- $(RTL_SOURCES)

# $(synth_checks): synthesis and equivalence of each of BUILDS, for the target synth
synth_checks = $(foreach b,$(BUILDS),$(call check,synth-$(b),$(call synth_cmd,$(b))) \
  $(call check,equiv-$(b),$(call equiv_cmd,$(b))))

# NETLIST SIMULATION
# $(call netlist_test,TEST,LANES): TEST on the synthesized netlist of a build,
# with the kit's cell models (timing off) and the macro models. Nothing is
# drawn at random, so every register starts unknown and the testbench's
# known-output assertions see what reset leaves.
NETLIST_PACKETS ?= 300
CELL_MODELS = $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v) $(ASAP7)/verilog/stdcell/empty.v
netlist_test = $(call sim_run,netlist-$(2)-$(1),$(TOP_SEED),-nospecify -f dv/tb/tb_netlist.f \
  +define+TB_LANES=$(2) $(CELL_MODELS) $(call synth_dir,$(2))/rgl_link.v --top $(TB_TOP) \
  +test=$(1) +packets=$(NETLIST_PACKETS))

# PLACE AND ROUTE
# The stock flow with the router as OpenROAD's executable, from the
# synthesized netlist and the layout settings in syn/config.mk, one unit
# (DESIGN_NAME, a module that synthesis kept) at a time, each build in its
# own flow variant. The run stops at the final report; the routed netlist is
# 6_final.v. PNR_CORES is the flow's NUM_CORES.
PNR = laypnr
PNR_DIR = $(BUILD_DIR)/pnr
PNR_CORES ?= 4
pnr_results = $(PNR_DIR)/results/asap7/$(2)/lanes$(1)
pnr_reports = $(PNR_DIR)/reports/asap7/$(2)/lanes$(1)
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(PNR_DIR) FLOW_VARIANT=lanes$(1) DESIGN_NAME=$(2) NUM_CORES=$(PNR_CORES) \
  OPENROAD_EXE=$$(command -v $(PNR)) SYNTH_NETLIST_FILES=$(call synth_dir,$(1))/rgl_link.v
# $(call pnr_cmd,LANES,MODULE): MODULE of that build from the netlist to its
# final report, every stage anew
pnr_cmd = cd $(ROOT) && rm -rf $(call pnr_results,$(1),$(2)) $(call pnr_reports,$(1),$(2)) \
  $(PNR_DIR)/logs/asap7/$(2)/lanes$(1) && $(call pnr_flow,$(1),$(2)) $(call pnr_results,$(1),$(2))/6_final.v \
  $(PNR_DIR)/logs/asap7/$(2)/lanes$(1)/6_report.log
# $(call pnr_report_cmd,LANES,MODULE): the layout's targets, read from its reports
pnr_report_cmd = cd $(ROOT) && syn/layout_report.sh lanes$(1)-$(2) $(call pnr_reports,$(1),$(2))

# ROUTED EQUIVALENCE
# The routed module takes the place of its synthesized one in a copy of the
# netlist, and equiv.sh proves that module alone against the RTL. The router
# writes a unit flat, so the kept modules below it (the lookup levels of the
# parse) leave the copy with it, unless a module outside still instantiates
# them. The netlist is read three times: module names, instances, copy.
pnr_drop = FNR == 1 { pass++ } $$1 == "module" { n = $$2; sub(/\(.*/, "", n) } \
  pass == 1 && $$1 == "module" { known[n] = 1 } pass == 2 && $$1 == "module" { parent = n; next } \
  pass == 2 && ($$1 in known) && $$1 != parent { edge[parent " " $$1] = 1 } \
  pass == 3 && FNR == 1 { drop[m] = 1; \
    do { more = 0; for (e in edge) { split(e, x, " "); if (drop[x[1]] && !drop[x[2]]) { drop[x[2]] = 1; more = 1 } } } while (more); \
    do { more = 0; for (e in edge) { split(e, x, " "); if (!drop[x[1]] && drop[x[2]] && x[2] != m) { drop[x[2]] = 0; more = 1 } } } while (more) } \
  pass == 3 && $$1 == "module" { skip = drop[n] } pass == 3 && !skip { print } pass == 3 && $$1 == "endmodule" { skip = 0 }
pnr_equiv_dir = $(PNR_DIR)/equiv/lanes$(1)/$(2)
pnr_equiv_cmd = cd $(ROOT) && d=$(call pnr_equiv_dir,$(1),$(2)) && rm -rf $$d && mkdir -p $$d/net && \
  routed=$(call pnr_results,$(1),$(2))/6_final.v && [ -s $$routed ] && \
  net=$(call synth_dir,$(1))/rgl_link.v && awk -v m=$(2) '$(pnr_drop)' $$net $$net $$net >$$d/net/rgl_link.v && \
  cat $$routed >>$$d/net/rgl_link.v && \
  EQUIV_JOBS=$(2) tools/equiv.sh $(1) $$d/net $$d/jobs $(EQUIV_THREADS) \
    $(CELL_LIBS) -- $(MACRO_LIBS) -- $(MACRO_PORTS) -- $(RTL_SOURCES)

# pnr_synth_check for each of PNR_BUILDS: synthesis, unless PNR_SYNTH=0 takes
# the netlist already in its folder; pnr_layout_check and pnr_equiv_check for
# each unit of PNR_UNITS, or of PNR_UNITS_LANES
PNR_SYNTH ?= 1
pnr_units = $(or $(PNR_UNITS),$(PNR_UNITS_$(1)))
pnr_synth_check = $(if $(filter 1,$(PNR_SYNTH)),$(call check,synth-$(1),$(call synth_cmd,$(1))))
pnr_layout_check = $(call check,pnr-$(1)-$(2),$(call pnr_cmd,$(1),$(2))) \
  $(call check,layout-$(1)-$(2),$(call pnr_report_cmd,$(1),$(2)))
pnr_equiv_check = $(call check,routed-equiv-$(1)-$(2),$(call pnr_equiv_cmd,$(1),$(2)))

# The same steps in two lists, for the targets pnr-layout and pnr-equiv,
# which run them one after another.
pnr_layout_checks = $(foreach b,$(PNR_BUILDS),$(call pnr_synth_check,$(b)) \
  $(foreach u,$(call pnr_units,$(b)),$(call pnr_layout_check,$(b),$(u))))
pnr_equiv_checks = $(foreach b,$(PNR_BUILDS),$(foreach u,$(call pnr_units,$(b)),$(call pnr_equiv_check,$(b),$(u))))
