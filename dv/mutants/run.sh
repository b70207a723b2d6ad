#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."
jobs=${1:-1}
shift
units=" $* "
table=dv/mutants/mutants.tsv
out=build/mutants
limit=${MUTANT_TIMEOUT:-1800}
mkdir -p $out
rm -f $out/*.rc $out/results.txt

# Each mutant runs in a copy of the tree, with no setting of the calling make.
copy() {
  rm -rf "$1" && mkdir -p "$1" &&
    tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$1"
}
run_make() {
  env -u MAKEFLAGS -u MFLAGS -u KNOWN_FAIL timeout "$limit" make --no-print-directory -C "$@"
}

# TABLE
if python3 dv/mutants/draw.py --check >$out/table.log 2>&1; then
  echo "PASS mutants-table"
else
  echo "FAIL mutants-table"
  sed 's/^/  /' $out/table.log
  failed=1
  [ -f $table ] || exit 1
fi
rows=$(awk -F'\t' -v units="$units" 'NR > 1 && index(units, " " $2 " ")' $table)
for unit in $units; do
  if ! cut -f2 <<<"$rows" | grep -qx "$unit"; then
    echo "FAIL mutants-$unit"
    echo "  no row of unit $unit in the table"
    failed=1
  fi
done
[ -n "$rows" ] || exit ${failed:-0}

# BASELINE
# A test kills nothing unless it passes on the tree as it is. A unit test that
# passed in make test (build/logs/unit-NAME.out) on the tree as it is now, with
# no source newer than that result, is taken from there; any other runs here.
copy $out/base
baseline() {
  local test=$1 result=build/logs/unit-${1#usim-}.out
  if [[ $test == usim-* ]] && grep -qx "PASS unit-${test#usim-}" $result 2>/dev/null &&
    [ -z "$(find Makefile rtl dv tools -newer $result -print -quit)" ]; then
    echo "taken from $result" >$out/base-$test.log
    echo 0 >$out/base-$test.rc
  else
    run_make $out/base "$test" CHECK_STOP=1 >$out/base-$test.log 2>&1
    echo $? >$out/base-$test.rc
  fi
}

# MUTANTS
# A kill is a failed test whose simulation reported an error, by its own
# check or its cycle watchdog. A build error or a wall-clock timeout is none.
# The first failed check ends a run (CHECK_STOP), as it settles the mutant.
# The run that killed a row before (first.tsv, as TEST:LANES) goes first
# through SIM_FIRST, which only reorders the unit's runs: a mutant that it
# no longer kills still meets every other run.
firsts=dv/mutants/first.tsv
run_one() {
  local id=$1 test=$2 dir=$out/$1 first
  first=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' $firsts 2>/dev/null)
  copy "$dir"
  if ! python3 dv/mutants/draw.py --apply "$id" "$dir" >$dir.log 2>&1; then
    echo gone >$dir.rc
  elif ! run_make "$dir" rtl-build >>$dir.log 2>&1; then
    echo unbuilt >$dir.rc
  else
    run_make "$dir" "$test" CHECK_STOP=1 ${first:+"SIM_FIRST=$first"} >>$dir.log 2>&1
    echo $? >$dir.rc
  fi
}

verdict() {
  local id=$1 test=$2 status=$3 dir=$out/$1 verdict reason
  case $(cat $dir.rc 2>/dev/null) in
    gone) verdict=FAIL reason="line gone, so the row leaves the table" ;;
    unbuilt) verdict=FAIL reason="not built, so the row leaves the table" ;;
    "") verdict=FAIL reason="no result" ;;
    *)
      if [ "$(cat $out/base-$test.rc 2>/dev/null)" != 0 ]; then
        verdict=FAIL reason="$test fails without the mutant"
      else
        case $(cat $dir.rc) in
          0)
            reason="survived $test"
            if [[ $status == equivalent* || $status == waived* || " ${KNOWN_FAIL:-} " == *" mutant-$id "* ]]; then
              verdict=KNOWN
            else
              verdict=FAIL
            fi
            ;;
          124) verdict=FAIL reason="wall-clock timeout after $limit s" ;;
          *)
            if grep -qs '^ran [1-9]' "$dir"/build/sim/*.status; then
              verdict=PASS reason="killed by $test$(awk '/^  FAIL / { print " (" $2 ")"; exit }' $dir.log)"
            else
              verdict=FAIL reason="$test failed with no error reported by the simulation"
            fi
            ;;
        esac
      fi
      ;;
  esac
  printf '%s mutant-%s\n  %s\n' "$verdict" "$id" "$reason"
}

# JOBS
# One pool runs the baselines and then the mutants, jobs at a time. The rows
# expected to survive (equivalent or waived) run every check of their test,
# so they go first; then the rest, longest test first (LONGEST, by CPU time
# in make test).
LONGEST="usim-ctrl usim-formatter usim-packer usim-fec usim-seq_replay usim-regs"
rank() {
  local i=0 t
  for t in $LONGEST; do
    [ "$t" = "$1" ] && { echo $i; return; }
    i=$((i + 1))
  done
  echo $i
}
queue=$(while IFS=$'\t' read -r id unit file line old new test status; do
  case $status in equivalent* | waived*) group=0 ;; *) group=1 ;; esac
  echo "$group $(rank "$test") $id $test"
done <<<"$rows" | sort -n -k1,1 -k2,2 -k3,3)
start() {
  "$@" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}
for test in $(awk '{ print $4 }' <<<"$queue" | awk '!seen[$0]++'); do
  start baseline "$test"
done
while read -r group rank id test; do
  start run_one "$id" "$test"
done <<<"$queue"
wait

while IFS=$'\t' read -r id unit file line old new test status; do
  verdict "$id" "$test" "$status"
done <<<"$(sort -n <<<"$rows")" | tee $out/results.txt
! grep -q '^FAIL ' $out/results.txt && [ -z "${failed:-}" ]
