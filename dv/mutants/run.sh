#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."
jobs=${1:-1}
shift
units=" $* "
table=dv/mutants/mutants.tsv
out=build/mutants
limit=${MUTANT_TIMEOUT:-600}
mkdir -p $out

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
# A test kills nothing unless it passes on the tree as it is.
copy $out/base
passing=" "
for test in $(cut -f7 <<<"$rows" | sort -u); do
  run_make $out/base "$test" >$out/base-$test.log 2>&1 && passing+="$test "
done

# MUTANTS
# A kill is a failed test whose simulation reported an error, by its own
# check or its cycle watchdog. A build error or a wall-clock timeout is none.
run_one() {
  local id=$1 test=$2 status=$3 dir=$out/$1 verdict reason
  copy "$dir"
  if ! python3 dv/mutants/draw.py --apply "$id" "$dir" >$dir.log 2>&1; then
    verdict=FAIL reason="line gone, so the row leaves the table"
  elif ! run_make "$dir" rtl-build >>$dir.log 2>&1; then
    verdict=FAIL reason="not built, so the row leaves the table"
  elif [[ $passing != *" $test "* ]]; then
    verdict=FAIL reason="$test fails without the mutant"
  else
    run_make "$dir" "$test" >>$dir.log 2>&1
    case $? in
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
          verdict=PASS reason="killed by $test"
        else
          verdict=FAIL reason="$test failed with no error reported by the simulation"
        fi
        ;;
    esac
  fi
  printf '%s mutant-%s\n  %s\n' "$verdict" "$id" "$reason" >$dir.result
}

while IFS=$'\t' read -r id unit file line old new test status; do
  run_one "$id" "$test" "$status" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done <<<"$rows"
wait

for id in $(cut -f1 <<<"$rows" | sort -n); do
  cat $out/$id.result
done | tee $out/results.txt
! grep -q '^FAIL ' $out/results.txt && [ -z "${failed:-}" ]
