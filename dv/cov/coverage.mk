# COVERAGE
# Line and branch coverage of the RTL (rtl/*.v, *.vh) under Verilator, from the
# unit testbenches (both builds) and the top-level tests in COV_TOP_TESTS, and
# the cover points of dv/cov/rgl_cover_*.sv. Runs are merged over every
# instance and parameter set (hierarchy and module suffix are dropped), so a
# point counts once per source location and is covered when any run hits it
# once. A file without points fails unless dv/cov/exclusions.txt names it, and
# each exclusion there carries a reason and, for a range, the text of its first
# line. Every cover point is listed with its hit count, and one that no run hit
# fails unless it is excluded.
COV_DIR ?= $(BUILD_DIR)/cov
override COV_DIR := $(abspath $(COV_DIR))
COV_UNITS ?= $(UNIT_TESTS)
# The top-level tests that, with the unit runs, reach every point that the
# other top-level tests reach: traffic with a reset of one end, every kind of
# channel error and replay, crossing L0p requests and the registers, and the
# directed tests of link loss in init, a full resend queue and crossing
# requests for one width.
COV_TOP_TESTS ?= reset_a_mid_traffic error_mix l0p_crossing apb_after_reset cover_init_link_lost \
  cover_sel_queue_full cover_crossing_same_width
# The simulator runs every seed and build of the units in make test. Under
# Verilator only the runs that reach points of their own are kept: the top
# level reaches every point of the large build's FEC, packer and control
# runs, and the seeds after the first reached no new point.
COV_ARGS_ctrl = LANE_BUILDS=4
COV_ARGS_fec = LANE_BUILDS=4 SEEDS=1
COV_ARGS_packer = LANE_BUILDS=4 SEEDS=1
COV_ARGS_formatter = SEEDS=1
COV_GOAL = 90
# Jobs run side by side under make's job server, COV_JOBS at a time. The top
# level is built once, and each test of COV_TOP_TESTS runs from that build as
# a job of its own, with its own data file. The longest jobs start first: the
# top-level build, which compiles its C++ with COV_TOP_BUILD_JOBS processes,
# then the units, those in COV_FIRST first (longest job first). Note that a
# unit build keeps the -j of its own Makefile, which comes before
# COV_BUILD_JOBS on Verilator's command line and wins.
COV_JOBS ?= $(shell nproc)
COV_BUILD_JOBS ?= 2
COV_TOP_BUILD_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
COV_FILES = $(notdir $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*.vh))
COV_POINT_FILES = $(wildcard $(ROOT)/dv/cov/rgl_cover_*.sv)
COV_LOG_DIR = $(COV_DIR)/logs
# Verilator hands every randomize() to an SMT solver, which takes most of the
# run time. Yices answers these small problems about four times faster than
# the default Z3.
COV_SOLVER ?= $(if $(shell command -v yices-smt2),yices-smt2 --incremental,z3 --in)
# The models are compiled at -O1, which builds faster than the default -Os
# and runs ten times faster than -O0. Loops are left as loops: unrolled, the
# word loops of the receive path made ten times more C++ and ran no faster.
# Without module inlining the two link instances of the top level share one
# copy of the code.
cov_flags = --coverage-line --coverage-user -fno-inline --unroll-count 1 -CFLAGS -O1 -j $(COV_BUILD_JOBS)
cov_dat = +verilator+coverage+file+$(COV_DIR)/dat/$(1).dat
cov_top_build = cd $(ROOT) && verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint \
  -Wno-style --build-jobs $(COV_TOP_BUILD_JOBS) $(cov_flags) -f $(TB_LIST) --top-module $(TB_TOP) -Mdir $(COV_DIR)/top -o vtb
cov_top_run = cd $(ROOT) && $(COV_DIR)/top/vtb +verilator+seed+$(TOP_SEED) +test=$(1) $(call cov_dat,top-$(1)) && \
  grep -q '^TEST $(1) PASS' $(COV_LOG_DIR)/cov-top-$(1).log
# Every exclusion needs a reason, and one of a range needs the text of the range's
# first line, so that an edit that moves the code fails here. The points whose
# first line lies in an excluded range are dropped from the merged data.
cov_check_exclusions = awk '/^[ \t]*(\#|$$)/ { next } \
  { rest = $$0; sub(/^[ \t]*[^ \t]+[ \t]+[^ \t]+/, "", rest); first = $$2 + 0 } \
  $$2 !~ /^[0-9]+(-[0-9]+)?$$/ { print "bad lines: " $$0; bad = 1; next } \
  first != 0 { if (!match(rest, /^[ \t]*"[^"]+"/)) { print "no quoted text: " $$0; bad = 1; next } \
    text = substr(rest, RSTART, RLENGTH); sub(/^[ \t]*"/, "", text); sub(/"$$/, "", text); rest = substr(rest, RLENGTH + 1); \
    for (i = 0; i < first && (getline line < $$1) > 0; i++); close($$1); \
    if (i < first || !index(line, text)) { printf "%s line %d does not hold \"%s\"\n", $$1, first, text; bad = 1 } } \
  rest !~ /[^ \t]/ { print "no reason: " $$0; bad = 1 } \
  END { exit bad }' dv/cov/exclusions.txt
cov_exclude = awk 'NR == FNR { if ($$0 !~ /^[ \t]*(\#|$$)/) { n = split($$2, r, "-"); \
  file[++k] = $$1; low[k] = r[1]; high[k] = r[n] } next } \
  /^C/ { f = $$0; sub(/.*\x01f\x02/, "", f); sub(/\x01.*/, "", f); l = $$0; sub(/.*\x01l\x02/, "", l); \
  sub(/\x01.*/, "", l); for (i = 1; i <= k; i++) if (f == file[i] && l + 0 >= low[i] && l + 0 <= high[i]) next } \
  { print }' dv/cov/exclusions.txt
# $(call cov_count,DAT,TYPE) prints the covered and total points of TYPE
cov_count = if grep -a -q -P '\x01t\x02$(2)\x01' $(1); then verilator_coverage --annotate-min 1 --filter-type $(2) $(1) | \
  awk '$$1 == "$(2)" { gsub(/[()\/]/, " "); print $$4, $$5 }'; else echo 0 0; fi
# The cover points declared in the sources, as MODULE.LABEL FILE, so that a
# point missing from the data fails instead of going unlisted.
cov_declared = for f in $(COV_POINT_FILES:$(ROOT)/%=%); do \
  m=$$(basename $$f .sv); sed -n -E "s|^[ \t]*(c_[A-Za-z0-9_]+)[ \t]*:.*|$$m.\1 $$f|p" $$f; done

.PHONY: coverage coverage-report cov-jobs $(addprefix cov-job-,$(COV_JOB_LIST))

# Each job writes its checks to NAME.out and its exit status to NAME.rc. A job
# fails on a FAIL line, a status other than 0, or no PASS or KNOWN line at all.
# A run listed in KNOWN_FAIL that fails leaves no data, and its points count
# only where other runs reach them.
COV_FIRST = formatter fec ctrl
COV_JOB_LIST = $(if $(COV_TOP_TESTS),top-build) $(filter $(COV_UNITS),$(COV_FIRST)) \
  $(filter-out $(COV_FIRST),$(COV_UNITS)) $(addprefix top-,$(COV_TOP_TESTS))
coverage: export VERILATOR_SOLVER = $(COV_SOLVER)
coverage: LOG_DIR = $(COV_LOG_DIR)
coverage:
	@st=0; cd $(ROOT) && rm -rf $(COV_DIR)/dat $(COV_DIR)/runs.status $(COV_DIR)/*.out $(COV_DIR)/*.rc && \
	  mkdir -p $(COV_DIR)/dat $(COV_LOG_DIR) $(LOG_DIR); \
	$(call check,cov-exclusions,$(cov_check_exclusions)) \
	$(MAKE) --no-print-directory -j $(COV_JOBS) cov-jobs LOG_DIR=$(COV_LOG_DIR); \
	for j in $(COV_JOB_LIST); do \
	  cat $(COV_DIR)/$$j.out 2>/dev/null; \
	  if [ "$$(cat $(COV_DIR)/$$j.rc 2>/dev/null)" != 0 ] || grep -q '^FAIL ' $(COV_DIR)/$$j.out || \
	    ! grep -q -E '^(PASS|KNOWN) ' $(COV_DIR)/$$j.out; then echo "FAIL cov-job-$$j"; st=1; fi; \
	done; \
	echo $$st >$(COV_DIR)/runs.status; \
	$(MAKE) --no-print-directory coverage-report

# A job's recipe always succeeds, so that a failed job stops no other; its
# result is in NAME.out and NAME.rc.
cov-jobs: $(addprefix cov-job-,$(COV_JOB_LIST))

# The unit builds go below COV_DIR, with their logs in COV_DIR/logs.
$(addprefix cov-job-,$(COV_UNITS)): cov-job-%:
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/$* test-verilator BUILD_DIR=$(COV_DIR) $(COV_ARGS_$*) \
	  'VL_COV_FLAGS=$(cov_flags)' 'VL_COV_RUN=$(call cov_dat,$$(1))' >$(COV_DIR)/$*.out 2>&1; \
	echo $$? >$(COV_DIR)/$*.rc

cov-job-top-build:
	@st=0; { $(call check,cov-top-build,$(cov_top_build)) } >$(COV_DIR)/top-build.out 2>&1; \
	echo $$st >$(COV_DIR)/top-build.rc

# A test of the top level runs once its build has passed.
$(addprefix cov-job-top-,$(COV_TOP_TESTS)): cov-job-top-%: cov-job-top-build
	@st=0; \
	if [ "$$(cat $(COV_DIR)/top-build.rc)" = 0 ]; then \
	  { $(call check,cov-top-$*,$(call cov_top_run,$*)) } >$(COV_DIR)/top-$*.out 2>&1; \
	else \
	  printf 'FAIL cov-top-%s\n  not run, as the top-level build failed\n' $* >$(COV_DIR)/top-$*.out; st=1; \
	fi; \
	echo $$st >$(COV_DIR)/top-$*.rc

# Merges the data of the last coverage run and reports on it.
coverage-report:
	@cd $(ROOT) && rm -rf $(COV_DIR)/annotated; \
	cat $(COV_DIR)/dat/*.dat 2>/dev/null | sed -e "s/\x01h\x02[^']*//" -e 's/\(\x01page\x02[^\x01]*\)__[^\x01]*/\1/' >$(COV_DIR)/all.dat; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/all.dat >/dev/null; \
	grep -a -e '^#' -e "^C '.f.rtl/" $(COV_DIR)/merged.dat | $(cov_exclude) - >$(COV_DIR)/rtl.dat; \
	verilator_coverage --annotate-min 1 --annotate-all --annotate $(COV_DIR)/annotated $(COV_DIR)/rtl.dat \
	  >$(COV_DIR)/annotate.log 2>&1; \
	grep -a " 0$$" $(COV_DIR)/rtl.dat | tr '\001\002' '|=' >$(COV_DIR)/uncovered.txt; \
	for f in $(COV_FILES); do \
	  grep -a -e '^#' -e "^C '.f.rtl/$$f." $(COV_DIR)/rtl.dat >$(COV_DIR)/one.dat; \
	  echo $$f $$($(call cov_count,$(COV_DIR)/one.dat,line)) $$($(call cov_count,$(COV_DIR)/one.dat,branch)); \
	done >$(COV_DIR)/summary.txt; \
	echo TOTAL $$($(call cov_count,$(COV_DIR)/rtl.dat,line)) $$($(call cov_count,$(COV_DIR)/rtl.dat,branch)) \
	  >>$(COV_DIR)/summary.txt; \
	awk -v goal=$(COV_GOAL) -v runs=$$(cat $(COV_DIR)/runs.status 2>/dev/null) \
	  'function pct(h, t) { return t ? sprintf("%5.1f%% %9s", 100 * h / t, h "/" t) : "  no points     " } \
	  NR == FNR { if ($$0 !~ /^[ \t]*(\#|$$)/) { sub(/.*\//, "", $$1); named[$$1] = 1 } next } \
	  NF != 5 { print "unparsed: " $$0; bad = 1; next } \
	  $$1 != "TOTAL" && !$$3 && !$$5 && !named[$$1] { print "no points: " $$1; bad = 1 } \
	  { printf "%-22s lines %s  branches %s\n", $$1, pct($$2, $$3), pct($$4, $$5) } \
	  END { if (runs != "0") print "a run failed or did not run"; \
	    ok = runs == "0" && !bad && $$3 && $$5 && $$2 * 100 >= goal * $$3 && $$4 * 100 >= goal * $$5; \
	    print (ok ? "PASS" : "FAIL") " coverage"; exit !ok }' dv/cov/exclusions.txt $(COV_DIR)/summary.txt >$(COV_DIR)/summary.log; \
	r=$$?; cat $(COV_DIR)/summary.log; \
	echo "  report $(COV_DIR)/annotated, uncovered points $(COV_DIR)/uncovered.txt"; \
	{ $(cov_declared); } >$(COV_DIR)/declared.txt; \
	grep -a "^C '.f.dv/cov/rgl_cover_.*.t.user." $(COV_DIR)/merged.dat | tr '\001\002' '|=' >$(COV_DIR)/points.txt; \
	awk -v listed=$(if $(filter coverage-points,$(KNOWN_FAIL)),1,0) \
	  'FILENAME == ARGV[1] { if ($$0 !~ /^[ \t]*(\#|$$)/) { n = split($$2, r, "-"); \
	    file[++k] = $$1; low[k] = r[1]; high[k] = r[n] } next } \
	  FILENAME == ARGV[2] { declared[$$1] = $$2; order[++d] = $$1; next } \
	  !/\|f=/ || !/\|l=/ || !/\|page=v_user\// || !/\|o=/ || $$NF !~ /^[0-9]+$$/ { print "unparsed: " $$0; bad = 1; next } \
	  { f = $$0; sub(/.*\|f=/, "", f); sub(/\|.*/, "", f); l = $$0; sub(/.*\|l=/, "", l); sub(/\|.*/, "", l); \
	    m = $$0; sub(/.*\|page=v_user\//, "", m); sub(/\|.*/, "", m); o = $$0; sub(/.*\|o=/, "", o); sub(/\|.*/, "", o); \
	    key = m "." o; hits[key] += $$NF; where[key] = f ":" l; \
	    for (i = 1; i <= k; i++) if (f == file[i] && l + 0 >= low[i] && l + 0 <= high[i]) excl[key] = 1 } \
	  END { for (i = 1; i <= d; i++) { key = order[i]; \
	      if (!(key in hits)) { printf "%-58s %10s  not in the data\n", key, "-"; bad = 1; continue } \
	      state = hits[key] ? "" : excl[key] ? "  excluded" : "  never hit"; \
	      if (!hits[key] && !excl[key]) missed++; if (hits[key]) hit++; \
	      printf "%-58s %10d%s\n", key, hits[key], state } \
	    for (key in hits) if (!(key in declared)) { print "undeclared: " key; bad = 1 } \
	    printf "cover points hit %d of %d, %d never hit and not excluded\n", hit, d, missed; \
	    ok = !bad && !missed && d; known = !ok && !bad && d && listed; \
	    print (ok ? "PASS" : known ? "KNOWN" : "FAIL") " coverage-points"; exit !(ok || known) }' \
	  dv/cov/exclusions.txt $(COV_DIR)/declared.txt $(COV_DIR)/points.txt >$(COV_DIR)/cover.log; \
	c=$$?; cat $(COV_DIR)/cover.log; \
	exit $$(( r || c ))
