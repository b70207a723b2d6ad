#!/usr/bin/env bash
# usage: prove.sh ROW LANES WORK JOBS TOP [BOX...]
set -u
cd "$(dirname "$0")/../../.."
row=$1 lanes=$2 work=$3 jobs=$4 top=$5
shift 5
boxes="$*"
settings=dv/mutants/proofs/row$row.eqy
fail() {
  echo "row $row: $*"
  exit 1
}
[ -f "$settings" ] || fail "no $settings"

# COPIES
# The design as it stands (gold) and a copy with the row applied by its text
# (gate), as the mutant run applies it.
rm -rf "$work" && mkdir -p "$work/gold" "$work/gate" || fail "cannot make $work"
cp -RL rtl "$work/gold/" && cp -RL rtl "$work/gate/" || fail "cannot copy rtl"
python3 dv/mutants/draw.py --apply "$row" "$work/gate" || fail "line gone"
diff -r "$work/gold/rtl" "$work/gate/rtl" && fail "the copy did not change"

# BOXES
# A box keeps only the ports of a module, in both copies alike. It is sound
# only for a module whose file the row leaves as it is.
stubs=""
for box in $boxes; do
  file=$(grep -l -E "^module $box\b" rtl/*.v)
  [ "$(wc -w <<<"$file")" = 1 ] || fail "no single file holds module $box"
  cmp -s "$work/gold/$file" "$work/gate/$file" || fail "the row changes boxed module $box"
  sed -n "/^module $box\b/,/^);/p" "$file" >"$work/$box.v" && echo endmodule >>"$work/$box.v"
  stubs+=" $work/$box.v"
done

# CONFIGURATION
# Both copies are read alike, the boxes in place of their modules; the row's
# own settings (matches, groups and strategies) follow.
files=$(sed -e 's://.*::' rtl/rgl_link.f | grep -v '^+')
for box in $boxes; do
  files=$(grep -v -x -F "$(grep -l -E "^module $box\b" rtl/*.v)" <<<"$files")
done
read_side() {
  echo "[$1]"
  echo "read_slang --empty-blackboxes -I $work/$1/rtl --top $top -G LANES=$lanes" \
    $(sed "s:^:$work/$1/:" <<<"$files") $stubs
  echo "prep -top $top"
  echo
}
{
  read_side gold
  read_side gate
  cat "$settings"
} >"$work/row$row.eqy"

# PROOF
# Only an ending of PASS proves the row; a failed, unknown or aborted
# partition fails it.
(cd "$work" && eqy -f -j "$jobs" -d eqy "row$row.eqy") >"$work/eqy.log" 2>&1
rc=$?
status=$(sed -n 's/.*\] DONE (\([A-Z]*\), rc=.*/\1/p' "$work/eqy.log" | tail -n 1)
grep -E "Could not prove|Warning|ERROR" "$work/eqy.log" | sed 's/^EQY [0-9:]* //' | head -n 20
echo "row $row: $top at LANES=$lanes, eqy exit $rc, ended ${status:-without a result}, log $work/eqy.log"
[ "$rc" -eq 0 ] && [ "$status" = PASS ]
