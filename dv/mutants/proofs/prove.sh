#!/usr/bin/env bash
# usage: prove.sh ROW LANES WORK JOBS TOP [BOX...]
set -u
cd "$(dirname "$0")/../../.."
row=$1 lanes=$2 work=$3 jobs=$4 top=$5
shift 5
boxes="$*"
settings=dv/mutants/proofs/row$row.eqy
controls=dv/mutants/proofs/controls.tsv
fail() {
  echo "FAIL row $row: $*"
  exit 1
}
[ -f "$settings" ] || fail "no $settings"

# CONTROL
# Each row has a control, a copy that is known not to be equivalent: the row
# applied and then one more line changed. The proof set-up must reject it in
# the named partition, the one that holds the row's own state.
control=$(awk -F'\t' -v row="$row" 'NR > 1 && $1 == row' "$controls" 2>/dev/null)
[ "$(grep -c . <<<"$control")" = 1 ] || fail "no single control in $controls"
IFS=$'\t' read -r _ partition file old new <<<"$control"

# COPIES
# The design as it stands (gold), a copy with the row applied by its text
# (gate), as the mutant run applies it, and the control.
rm -rf "$work" && mkdir -p "$work/gold" "$work/gate" "$work/control" || fail "cannot make $work"
for side in gold gate control; do
  cp -RL rtl "$work/$side/" || fail "cannot copy rtl"
done
python3 dv/mutants/draw.py --apply "$row" "$work/gate" >/dev/null || fail "line gone"
python3 dv/mutants/draw.py --apply "$row" "$work/control" >/dev/null || fail "line gone"
diff -r "$work/gold/rtl" "$work/gate/rtl" >/dev/null && fail "the row did not change the copy"
python3 - "$work/control/$file" "$old" "$new" <<'EOF' || fail "control line not found once in $file"
import sys
path, old, new = sys.argv[1:]
lines = open(path).read().splitlines()
hits = [i for i, line in enumerate(lines) if line.strip() == old]
if len(hits) != 1:
    sys.exit(1)
text = lines[hits[0]]
lines[hits[0]] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines) + "\n")
EOF

# Two partitions of one name share a folder, so only one of them would run.
once() {
  local twice
  twice=$(cut -d' ' -f2 "$1/partition.list" 2>/dev/null | sort | uniq -d)
  [ -z "$twice" ] || fail "partitions named twice in $1: $twice"
}

# BOXES
# A box keeps only the ports of a module, in every copy alike. It is sound
# only for a module whose file neither the row nor the control changes.
stubs=""
for box in $boxes; do
  path=$(grep -l -E "^module $box\b" rtl/*.v)
  [ "$(wc -w <<<"$path")" = 1 ] || fail "no single file holds module $box"
  for side in gate control; do
    cmp -s "$work/gold/$path" "$work/$side/$path" || fail "the $side copy changes boxed module $box"
  done
  { grep '^`include' "$path"; sed -n "/^module $box\b/,/^);/p" "$path"; echo endmodule; } >"$work/$box.v"
  stubs+=" $work/$box.v"
done

# CONFIGURATION
# Each copy is read alike, the boxes in place of their modules; the row's own
# settings (matches, partitions and strategies) follow.
files=$(sed -e 's://.*::' rtl/rgl_link.f | grep -v '^+')
for box in $boxes; do
  files=$(grep -v -x -F "$(grep -l -E "^module $box\b" rtl/*.v)" <<<"$files")
done
read_side() {
  echo "[$1]"
  echo "read_slang --empty-blackboxes -I $work/$2/rtl --top $top -G LANES=$lanes" \
    $(sed "s:^:$work/$2/:" <<<"$files") $stubs
  echo "prep -top $top"
  echo
}
{
  read_side gold gold
  read_side gate gate
  cat "$settings"
} >"$work/row$row.eqy"
{
  read_side gold gold
  read_side gate control
  cat "$settings"
} >"$work/control.eqy"

# PROOF
# Only an ending of PASS proves the row; a failed, unknown or aborted
# partition fails it.
(cd "$work" && eqy -f -j "$jobs" -d eqy "row$row.eqy") >"$work/eqy.log" 2>&1
rc=$?
once "$work/eqy"
status=$(sed -n 's/.*\] DONE (\([A-Z]*\), rc=.*/\1/p' "$work/eqy.log" | tail -n 1)
count=$(grep -c "Successfully proved equivalence of partition" "$work/eqy.log")
grep -E "Could not prove|Warning|ERROR" "$work/eqy.log" | sed 's/^EQY [0-9:]* //' | head -n 20
if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
  echo "PASS proof: $top at LANES=$lanes, $count partitions proved, log $work/eqy.log"
else
  echo "FAIL proof: $top at LANES=$lanes, eqy exit $rc, ended ${status:-without a result}, log $work/eqy.log"
  failed=1
fi

# CONTROL RUN
# The control's partitions are made as for the proof, and only the named one
# is run. It must end FAIL, with a counterexample; PASS, unknown or an error
# fails the check.
(cd "$work" && eqy -f -m -d control-eqy "control.eqy") >"$work/control.log" 2>&1
once "$work/control-eqy"
target=$(awk -F/ -v name="$partition" '$2 == name' "$work/control-eqy/summary_targets.list" 2>/dev/null)
if [ -z "$target" ]; then
  result="no partition $partition"
else
  make -C "$work/control-eqy" -f strategies.mk "$target" >>"$work/control.log" 2>&1
  result=$(awk '{ print $1 }' "$work/control-eqy/$target" 2>/dev/null)
fi
if [ "$result" = FAIL ]; then
  echo "PASS control: $partition rejects $file with '$new', log $work/control.log"
else
  echo "FAIL control: $partition ended ${result:-without a result} on $file with '$new', log $work/control.log"
  failed=1
fi
[ -z "${failed:-}" ]
