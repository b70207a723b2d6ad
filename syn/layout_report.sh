#!/usr/bin/env bash
# Reads one layout's reports and prints a PASS or FAIL line per target:
# every net routed, no router DRC violation, no negative setup or hold slack
# at each corner, and the cell, macro and area figures. A missing report or
# a line that does not parse is a FAIL.
#
# usage: syn/layout_report.sh NAME REPORTS_DIR [CORNER..]
set -u
name=$1 reports=$2
shift 2
corners=("$@")
[ $# -gt 0 ] || corners=(WC BC)
summary=$reports/6_summary.rpt
drc=$reports/5_route_drc.rpt
failed=0

pass() { echo "PASS $name $1"; }
fail() { echo "FAIL $name $1"; failed=1; }

# value KEY: the number after KEY on its line of the summary
value() {
  awk -v key="$1" '$1 == key && $2 ~ /^-?[0-9.]+$/ { print $2; found = 1; exit }
    END { if (!found) exit 1 }' "$summary"
}

if [ ! -s "$summary" ]; then
  fail "summary: no report $summary"
  exit 1
fi

# ROUTING
if unrouted=$(value unrouted_nets) && routed=$(value routed_nets); then
  if [ "$unrouted" -eq 0 ] && [ "$routed" -gt 0 ]; then
    pass "routing: $routed nets routed, 0 unrouted"
  else
    fail "routing: $routed nets routed, $unrouted unrouted"
  fi
else
  fail "routing: no net counts in $summary"
fi

# DRC
# The router writes one entry per violation, each opened by a line naming
# its type.
if [ -f "$drc" ]; then
  count=$(grep -c 'violation type' "$drc")
  if [ "$count" -eq 0 ]; then pass "drc: 0 violations"; else fail "drc: $count violations ($drc)"; fi
else
  fail "drc: no report $drc"
fi

# TIMING
for corner in "${corners[@]}"; do
  for check in setup hold; do
    line=$(awk -v c="$check" -v k="$corner" '$1 == c && $2 == k && $3 == "wns" && $5 == "tns" \
      && $4 ~ /^-?[0-9.]+$/ && $6 ~ /^-?[0-9.]+$/ { print $4, $6; exit }' "$summary")
    if [ -z "$line" ]; then
      fail "$check-$corner: no slack in $summary"
      continue
    fi
    read -r wns tns <<<"$line"
    if awk -v w="$wns" 'BEGIN { exit !(w >= 0) }'; then
      pass "$check-$corner: WNS $wns ps, TNS $tns ps"
    else
      fail "$check-$corner: WNS $wns ps, TNS $tns ps"
    fi
  done
done

# SIZE
for key in cells macros cell_area macro_area die_area; do
  if v=$(value $key); then pass "$key: $v"; else fail "$key: not in $summary"; fi
done
exit $failed
