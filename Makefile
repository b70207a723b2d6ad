include tools/flow.mk

# BUILDS
# LANES=16 is the large build and LANES=4 the small build. Lint and elab
# check both; SMALL_BUILD=0 leaves the small build out.
SMALL_BUILD ?= 1
BUILDS = $(strip 16 $(if $(filter 1,$(SMALL_BUILD)),4))

# TESTS
# Every folder dv/unit/NAME/ holds a Makefile whose target test-sim runs that
# unit's tests under the simulator (check unit-NAME); its target test-verilator
# runs the same tests under Verilator, for make coverage. Each of TOP_TESTS is
# one run of dv/tb (check top-NAME) on TOP_SEED; the names follow the test plan.
UNIT_TESTS = $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
TOP_TESTS ?= tb_selftest channel_selftest clean_traffic latency rx_rate \
  reset_a_mid_traffic reset_b_mid_traffic apb_after_reset \
  fec_correctable fec_directed ber_default replay_uncorrectable goodput \
  lane_drop_retrain retrain_beats_lost replay_limit_retrain nak_resend_in_flight \
  wrap_in_gbn lp_carrier_loss mid_flit_resend double_loss_gbn error_mix \
  review_hold_distance review_reset_idle review_mid_packet_pause review_flag_wait \
  review_np_deadlock review_np_store_at_pool review_init_in_flight \
  review_init_lost_answers credits_stalled_consumer credits_np_exhausted \
  l0p_widths_a l0p_widths_b l0p_idle_slots l0p_crossing l0p_timeouts l0p_corrupt \
  l0p_index_wrap l0p_during_replay l0p_retrain_mid l0p_latency \
  regs_map regs_counters regs_retrain regs_interrupts regs_collisions regs_init_epoch \
  credits_update_loss cover_init_link_lost cover_flag_wait_drop cover_sel_queue_full \
  cover_crossing_same_width \
  ring_drain_arrival \
  link_down_traffic \
  link_down_replay \
  link_down_gbn \
  link_down_l0p \
  retrain_random \
  link_loss_mid_flit \
  three_gaps_lost_nak \
  soak_1e2 \
  rx_rate_after_stall \
  bad_limit_retrain \
  bad_limit_link_lost_traffic \
  link_down_held_beat \
  replay_timer_ack_start replay_timer_new_start replay_timer_counters replay_timer_write \
  gbn_nak_later resend_count_exit \
  replay_held_gbn_retrain replay_held_gbn_timer replay_held_random \
  replay_ack_held_resend replay_nak_freed_ignored \
  held_repeat_spacing held_repeat_width l0p_request_after_switch credits_exact_returns \
  reset_one_cycle_a reset_one_cycle_b bad_limit_consecutive \
  timers_across_widths timers_nak_retry timers_l0p_widths timers_l0p_switch \
  timers_replay_widths replay_release_end gbn_freed_dense timer_writes \
  short_retrain_widths \
  held_repeat_second_gap gbn_nak_outstanding
TOP_SEED ?= 1
# RAM_MACROS=1 runs the top-level tests with the RAMs tiled from the platform
# macros and their simulation models in dv/models
RAM_MACROS ?= 0
ifeq ($(RAM_MACROS),1)
TB_LIST = dv/tb/tb_macros.f
endif

# KNOWN_FAIL lists checks (such as top-latency) that fail for a known issue.
# They still run and print KNOWN NAME instead of FAIL NAME, and do not fail
# the target. A listed check that passes prints PASS as usual.
# top-credits_update_loss: a held range late while the commit point walks
# (known issues in the README)
KNOWN_FAIL ?= top-credits_update_loss
export KNOWN_FAIL

# MUTANTS
# Units whose rows of dv/mutants/mutants.tsv run; a unit joins once its own
# tests pass. The registers drew no row of the 30.
MUTANT_UNITS ?= tx_packer tx_protect replay lane_stripe width_ctrl rx_fec rx_sequencer rx_unpacker flow_control
MUTANT_JOBS ?= $(shell nproc)

# PLACE AND ROUTE
# Both builds are past 40,000 cells, so each is laid out unit by unit, every
# unit being a module that synthesis keeps. The receive unpacker is laid out
# as its parse, ring and format parts. PNR_UNITS picks units of every build in
# PNR_BUILDS; by default each build takes its own list, longest layout first.
# make pnr runs PNR_JOBS units side by side, each on PNR_CORES cores, and
# reports them in list order.
PNR_BUILDS ?= $(BUILDS)
PNR_UNITS_16 ?= rgl_rx_parse rgl_rx_ring rgl_rx_format rgl_tx_packer rgl_rx_fec rgl_tx_protect \
  rgl_lane_stripe rgl_rx_sequencer rgl_regs rgl_replay rgl_width_ctrl rgl_flow_control
PNR_UNITS_4 ?= rgl_rx_ring rgl_rx_fec rgl_rx_beat_parse rgl_tx_protect rgl_lane_stripe rgl_regs \
  rgl_rx_sequencer rgl_tx_packer rgl_rx_format rgl_replay rgl_flow_control rgl_width_ctrl
PNR_JOBS ?= $(shell n=$$(nproc); echo $$(( n / 3 > 0 ? n / 3 : 1 )))

# LINT
# Waivers of slang warnings, each with its reason.
SLANG_WAIVERS =
verilator_lint = cd $(ROOT) && verilator --lint-only -Wall --default-language 1364-2005 \
  --top-module $(TOP) -GLANES=$(1) dv/lint/waivers.vlt $(RTL_SOURCES)
slang_lint = cd $(ROOT) && slang --std 1364-2005 -Wextra -Werror $(SLANG_WAIVERS) \
  --top $(TOP) -G LANES=$(1) $(RTL_SOURCES)

.DEFAULT_GOAL := help
.PHONY: help lint test elab model synth netlist-sim pnr pnr-layout pnr-equiv mutants clean rtl-build

help:
	@echo "make lint      Verilator and slang on each build ($(BUILDS))"
	@echo "make test      unit tests ($(or $(UNIT_TESTS),none found)) and top-level tests ($(TOP_TESTS))"
	@echo "make elab      synthesis reads each build and refuses latches, loops and bad nets"
	@echo "make formal    the formal proofs of dv/formal"
	@echo "make coverage  line, branch and cover-point coverage of the unit and top-level tests"
	@echo "make model     the protocol models (not in CI)"
	@echo "make netlist-sim  clean traffic on the netlists of make synth (not in CI)"
	@echo "make synth     synthesis of each build ($(BUILDS)), reports in build/synth/lanesN, and its equivalence"
	@echo "make pnr       synthesis, then layout, layout checks and routed equivalence of each unit, PNR_JOBS at a time (not in CI)"
	@echo "make pnr-layout  the same without the routed equivalence, which make pnr-equiv runs on the layouts"
	@echo "make mutants   mutants of the units in MUTANT_UNITS ($(or $(MUTANT_UNITS),none))"
	@echo "make mutant-proofs  equivalence proofs of the mutants that survive their tests"
	@echo "make clean     remove build/"
	@echo "Each check prints PASS, FAIL or KNOWN and its name; logs are in build/logs."

lint:
	@st=0; \
	$(foreach b,$(BUILDS),$(call check,verilator-$(b),$(call verilator_lint,$(b))) \
	  $(call check,slang-$(b),$(call slang_lint,$(b)))) \
	exit $$st

# $(call side_by_side,ORDER,CHECKS,JOBS) makes the targets CHECKS, JOBS at a
# time and started in the order ORDER, then prints each one's output in the
# order of CHECKS; a check that left no output or printed a FAIL line sets
# st=1. make test, make formal and make pnr run their checks this way.
side_by_side = mkdir -p $(LOG_DIR); rm -f $(2:%=$(LOG_DIR)/%.out); \
  printf '%s\n' $(1) | xargs -P $(3) -I{} sh -c '$(MAKE) --no-print-directory {} >$(LOG_DIR)/{}.out 2>&1'; \
  for c in $(2); do \
    if [ -s $(LOG_DIR)/$$c.out ]; then cat $(LOG_DIR)/$$c.out; else echo "FAIL $$c"; echo "  no result"; st=1; fi; \
    grep -q '^FAIL ' $(LOG_DIR)/$$c.out 2>/dev/null && st=1; \
  done;

# The checks run side by side, TEST_JOBS at a time, and report in list order.
# Every top-level test runs on the large build (top-NAME) and on the small
# build (small-NAME). They start longest first, so that no long check is left
# to run alone at the end: TEST_FIRST holds the checks that took 40 s of CPU
# time or more in make test, longest first, and the rest follow in list order.
TEST_JOBS ?= $(shell nproc)
TEST_CHECKS = $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS)) $(addprefix small-,$(TOP_TESTS))
TEST_FIRST_UNITS = ctrl formatter
TEST_FIRST_TOP = timers_l0p_switch timers_across_widths timers_l0p_widths timers_nak_retry gbn_freed_dense \
  timers_replay_widths replay_held_random goodput replay_uncorrectable regs_counters ber_default replay_limit_retrain \
  l0p_corrupt lane_drop_retrain error_mix review_flag_wait cover_sel_queue_full lp_carrier_loss \
  credits_update_loss review_np_deadlock clean_traffic l0p_timeouts regs_retrain l0p_latency \
  credits_stalled_consumer l0p_retrain_mid l0p_index_wrap credits_np_exhausted \
  review_mid_packet_pause retrain_beats_lost review_np_store_at_pool l0p_widths_b l0p_idle_slots \
  l0p_widths_a fec_correctable mid_flit_resend rx_rate review_hold_distance cover_flag_wait_drop \
  review_init_in_flight double_loss_gbn l0p_during_replay nak_resend_in_flight l0p_crossing \
  reset_b_mid_traffic regs_map wrap_in_gbn cover_init_link_lost gbn_nak_outstanding
TEST_FIRST = $(foreach c,$(addprefix unit-,$(TEST_FIRST_UNITS)) \
  $(foreach t,$(TEST_FIRST_TOP),top-$(t) small-$(t)),$(filter $(c),$(TEST_CHECKS)))
TEST_ORDER = $(TEST_FIRST) $(filter-out $(TEST_FIRST),$(TEST_CHECKS))
test:
	@st=0; $(if $(UNIT_TESTS),,echo "FAIL unit-tests"; echo "  no folder in dv/unit"; st=1;) \
	$(call side_by_side,$(TEST_ORDER),$(TEST_CHECKS),$(TEST_JOBS)) exit $$st

unit-%:
	@st=0; $(call check,unit-$*,$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test-sim) exit $$st

# the same, under the name the mutant table uses
usim-%:
	@st=0; $(call check,usim-$*,$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test-sim) exit $$st

top-%:
	@st=0; $(call check,top-$*,$(call top_test,$*,$(TOP_SEED))) exit $$st

# a top-level test on the small build
small-%:
	@st=0; $(call check,small-$*,$(call top_test_small,$*,$(TOP_SEED))) exit $$st

elab:
	@st=0; $(foreach b,$(BUILDS),$(call check,elab-$(b),$(call elab_cmd,$(b)))) exit $$st

model:
	@st=0; $(call check,model,$(MAKE) --no-print-directory -C $(ROOT)/model) exit $$st

synth:
	@st=0; $(synth_checks) exit $$st

# one top-level test on the netlist of each build that make synth left
NETLIST_TEST ?= clean_traffic
netlist-sim:
	@st=0; $(foreach b,$(BUILDS),$(call check,netlist-$(b),$(call netlist_test,$(NETLIST_TEST),$(b)))) exit $$st

# Each unit's layout, layout checks and routed equivalence run as one job
# (pnr-unit-LANES-MODULE), after the synthesis of every build, and pnr-cover
# fails when a module that synthesis kept is in no unit laid out.
PNR_JOB_LIST = $(foreach b,$(PNR_BUILDS),$(addprefix pnr-unit-$(b)-,$(call pnr_units,$(b))))
pnr:
	@st=0; $(foreach b,$(PNR_BUILDS),$(call pnr_synth_check,$(b)) \
	  $(if $(PNR_UNITS),,$(call check,pnr-cover-$(b),$(call pnr_cover_cmd,$(b))))) \
	$(call side_by_side,$(PNR_JOB_LIST),$(PNR_JOB_LIST),$(PNR_JOBS)) exit $$st

pnr_unit_lanes = $(word 1,$(subst -, ,$(1)))
pnr_unit_module = $(patsubst $(call pnr_unit_lanes,$(1))-%,%,$(1))
pnr-unit-%:
	@st=0; $(call pnr_layout_check,$(call pnr_unit_lanes,$*),$(call pnr_unit_module,$*)) \
	  $(call pnr_equiv_check,$(call pnr_unit_lanes,$*),$(call pnr_unit_module,$*)) exit $$st

# $(call pnr_cover_cmd,LANES): walks the kept modules of the netlist from the
# top; each must be a unit of the build's list or hold kept modules that are.
# The cells of the modules above the units (connecting buffers) are counted.
pnr_cover = FNR == NR { if ($$1 == "module") { n = $$2; sub(/\(.*/, "", n); known[n] = 1 } next } \
  $$1 == "module" { m = $$2; sub(/\(.*/, "", m); next } \
  ($$1 in known) && $$1 != m { child[m] = child[m] " " $$1; next } \
  $$1 ~ /_ASAP7_75t_R$$/ { cells[m]++ } \
  END { for (k = split(units, u, " "); k > 0; k--) unit[u[k]] = 1; open[1] = top; n = 1; bad = 0; \
    while (n > 0) { x = open[n--]; if (x in unit) { laid[x] = 1; continue } \
      glue += cells[x]; split("", c); k = split(child[x], c, " "); \
      if (k == 0) { print "FAIL not laid out: " x; bad = 1 } \
      for (; k > 0; k--) open[++n] = c[k] } \
    for (x in unit) if (!(x in laid)) { print "FAIL not a kept module of this build: " x; bad = 1 } \
    if (!bad) print "PASS every kept module lies in a unit laid out; " glue + 0 " cells above the units"; exit bad }
pnr_cover_cmd = cd $(ROOT) && net=$(call synth_dir,$(1))/rgl_link.v && [ -s $$net ] && \
  awk -v top=$(TOP) -v units="$(PNR_UNITS_$(1))" '$(pnr_cover)' $$net $$net

pnr-layout:
	@st=0; $(pnr_layout_checks) exit $$st

pnr-equiv:
	@st=0; $(pnr_equiv_checks) exit $$st

mutants:
	@dv/mutants/run.sh $(MUTANT_JOBS) $(MUTANT_UNITS)

# the large build compiled by the simulator, to tell a mutant that does not build
rtl-build:
	@st=0; $(call check,rtl-build,$(call sim_build,16)) exit $$st

clean:
	rm -rf $(BUILD_DIR)

include dv/cov/coverage.mk
include dv/formal/formal.mk
include dv/mutants/proofs.mk
