# COVERAGE
# Line and branch coverage of the RTL (rtl/*.v, *.vh) under Verilator, from the
# unit testbenches (both builds) and the top-level tests in COV_TOP_TESTS. Runs
# are merged over every instance and parameter set (hierarchy and module suffix
# are dropped), so a point counts once per source location and is covered when
# any run hits it once. A file without points fails unless dv/cov/exclusions.txt
# names it, and each exclusion there carries a reason.
COV_DIR = $(BUILD_DIR)/cov
COV_UNITS ?= $(UNIT_TESTS)
COV_TOP_TESTS ?=
COV_GOAL = 90
COV_FILES = $(notdir $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*.vh))
cov_flags = --coverage-line --coverage-user
cov_dat = +verilator+coverage+file+$(COV_DIR)/dat/$(1).dat
cov_top_build = cd $(ROOT) && verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint \
  -Wno-style -j $(shell nproc) $(cov_flags) -f $(TB_LIST) --top-module $(TB_TOP) -Mdir $(COV_DIR)/top -o vtb
cov_top_run = cd $(ROOT) && $(COV_DIR)/top/vtb +verilator+seed+$(TOP_SEED) +test=$(1) $(call cov_dat,top-$(1)) && \
  grep -q '^TEST $(1) PASS' $(LOG_DIR)/cov-top-$(1).log
# Every exclusion needs a reason. The points whose first line lies in an excluded
# range are dropped from the merged data.
cov_check_exclusions = awk '/^[ \t]*(\#|$$)/ { next } NF < 3 { print "no reason: " $$0; bad = 1 } \
  END { exit bad }' dv/cov/exclusions.txt
cov_exclude = awk 'NR == FNR { if ($$0 !~ /^[ \t]*(\#|$$)/) { n = split($$2, r, "-"); \
  file[++k] = $$1; low[k] = r[1]; high[k] = r[n] } next } \
  /^C/ { f = $$0; sub(/.*\x01f\x02/, "", f); sub(/\x01.*/, "", f); l = $$0; sub(/.*\x01l\x02/, "", l); \
  sub(/\x01.*/, "", l); for (i = 1; i <= k; i++) if (f == file[i] && l + 0 >= low[i] && l + 0 <= high[i]) next } \
  { print }' dv/cov/exclusions.txt
# $(call cov_count,DAT,TYPE) prints the covered and total points of TYPE
cov_count = if grep -a -q -P '\x01t\x02$(2)\x01' $(1); then verilator_coverage --annotate-min 1 --filter-type $(2) $(1) | \
  awk '$$1 == "$(2)" { gsub(/[()\/]/, " "); print $$4, $$5 }'; else echo 0 0; fi

.PHONY: coverage coverage-report

# The unit builds go below COV_DIR. Their folders named after the unit are made
# here, as Verilator makes only the last folder of -Mdir.
coverage:
	@st=0; cd $(ROOT) && rm -rf $(COV_DIR)/dat $(COV_DIR)/runs.status && \
	  mkdir -p $(COV_DIR)/dat $(LOG_DIR) $(addprefix $(COV_DIR)/,$(COV_UNITS)); \
	$(call check,cov-exclusions,$(cov_check_exclusions)) \
	for u in $(COV_UNITS); do \
	  $(MAKE) --no-print-directory -C dv/unit/$$u test-verilator BUILD_DIR=$(COV_DIR) \
	    'VL_COV_FLAGS=$(cov_flags)' 'VL_COV_RUN=$(call cov_dat,$$(1))' >$(COV_DIR)/$$u.out 2>&1 & \
	done; wait; \
	for u in $(COV_UNITS); do cat $(COV_DIR)/$$u.out; grep -q '^FAIL ' $(COV_DIR)/$$u.out && st=1; done; \
	$(if $(COV_TOP_TESTS),$(call check,cov-top-build,$(cov_top_build)) \
	  $(foreach t,$(COV_TOP_TESTS),$(call check,cov-top-$(t),$(call cov_top_run,$(t))))) \
	echo $$st >$(COV_DIR)/runs.status; \
	$(MAKE) --no-print-directory coverage-report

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
	exit $$r
