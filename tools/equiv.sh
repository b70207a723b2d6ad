#!/usr/bin/env bash
# Equivalence of the synthesized netlist with its RTL, module by module, by
# eqcheck. Synthesis keeps the units, and the parts of the largest ones, as
# modules of their own (tools/synth.tcl). Each kept module M is proved in one
# job: the golden is a reference of the whole design that `gatesyn ref` writes
# with every other kept module as a box, and the candidate holds the netlist's
# modules from the top down to M, with the same boxes. A last job proves the
# top module with all kept modules as boxes. Every job runs from rgl_link, so
# each module has the parameters of its place. The RAM macros are cells of
# their Liberty files, which carry no function, so eqcheck compares them at
# their pins. A job passes only when eqcheck exits 0; 2 (no answer) and any
# other code fail.
#
# usage: tools/equiv.sh LANES SYNTH_DIR EQUIV_DIR THREADS CELL_LIBS.. -- MACRO_LIBS.. -- MACRO_PORTS.. -- RTL..
# EQUIV_JOBS limits the jobs to these modules (every kept module and rgl_link by default);
# EQUIV_BUDGET is the wall-clock budget of each job in seconds; EQUIV_TOP
# names the top of a netlist that synth.tcl wrote for one unit alone.
# Run from the repository root. Each job runs in EQUIV_DIR/MODULE with its
# inputs in EQUIV_DIR/MODULE/in, as eqcheck refuses inputs in its working folder.
set -u
lanes=$1 synth=$2 out=$3 threads=$4
shift 4
take() { list=(); while [ $# -gt 0 ] && [ "$1" != -- ]; do list+=("$1"); shift; done; }
take "$@"; cell_libs=("${list[@]}"); shift $((${#list[@]} + 1))
take "$@"; macro_libs=("${list[@]}"); shift $((${#list[@]} + 1))
take "$@"; macro_ports=("${list[@]}"); shift $((${#list[@]} + 1))
rtl=("$@")
budget=${EQUIV_BUDGET:-1800}
top=${EQUIV_TOP:-rgl_link}

net=$synth/$top.v
[ -s "$net" ] || { echo "FAIL equiv-$lanes"; echo "  no netlist $net"; exit 1; }
mkdir -p "$out"

# KEPT HIERARCHY
# Each module of the netlist and the module that instantiates it.
awk '
  FNR == NR { if ($1 == "module") { name = $2; sub(/\(.*/, "", name); defined[name] = 1 } next }
  $1 == "module" { current = $2; sub(/\(.*/, "", current); next }
  ($1 in defined) && $1 != current { print $1, current }
' "$net" "$net" | sort -u >"$out/parents.txt"
# A module that synthesis built differently in several places is written in
# variants (name$1 ..); each job takes a module of the RTL with all its
# variants, and a variant in a box is named as its module.
base_of() { echo "${1%%\$*}"; }
kept=$(cut -d' ' -f1 "$out/parents.txt" | sort -u | tr '\n' ' ')
[ -n "$kept" ] || { echo "FAIL equiv-$lanes"; echo "  the netlist keeps no module below $top"; exit 1; }
kept_bases=$(for module in $kept; do base_of "$module"; done | sort -u | tr '\n' ' ')
# path_of BASE: the variants of BASE and every module above them up to the top
path_of() {
  local path="" module open
  open=$(for module in $kept; do [ "$(base_of "$module")" != "$1" ] || echo "$module"; done)
  [ "$1" != "$top" ] || open=$top
  [ -n "$open" ] || return 1
  while [ -n "$open" ]; do
    set -- $open
    module=$1
    shift
    open="$*"
    [[ " $path " != *" $module "* ]] || continue
    path="$path $module"
    [ "$module" != "$top" ] || continue
    parents=$(awk -v m="$module" '$1 == m { print $2 }' "$out/parents.txt")
    [ -n "$parents" ] || return 1
    open="$open $parents"
  done
  echo "$path"
}
jobs=${EQUIV_JOBS:-$kept_bases $top}
# the build's size, where the top takes it
lanes_arg=()
if awk -v m="$top" '$1 == "module" { name = $2; sub(/[^A-Za-z0-9_].*/, "", name); head = name == m }
    head && /parameter +LANES[^A-Za-z0-9_]/ { found = 1 } head && /\) *\(|\);/ { head = 0 }
    END { exit !found }' $(for file in "${rtl[@]}"; do [ ! -f "$file" ] || echo "$file"; done); then
  lanes_arg=(-G LANES="$lanes")
fi

# cells MODULES..: the cell instances of these modules of the netlist, as
# synthesis writes them or as the router does (after layout)
cells() {
  awk -v want=" $* " '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); inside = index(want, " " name " ") > 0; next }
    inside && /^ +[A-Za-z_][A-Za-z0-9_$]* +[^ ]+ +\(/ && $1 !~ /^(input|output|inout|wire|assign)$/ { count++ }
    END { print count + 0 }
  ' "$net"
}

# run NAME DIR SIZE: eqcheck on the job, one result line
failed=0 judged=0
run() {
  local name=$1 dir=$2 size=$3 start=$SECONDS rc
  judged=$((judged + 1))
  (cd "$dir" && eqcheck --config job.yaml) >"$dir/eqcheck.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "PASS $name ($((SECONDS - start)) s, $size cells)"
  else
    echo "FAIL $name (exit $rc after $((SECONDS - start)) s, $size cells, $dir/eqcheck.log)"
    grep -i 'verdict' "$dir/eqcheck.log" | tail -n 1 | cut -c1-300 | sed 's/^/  /'
    failed=1
  fi
}
refused() {
  echo "FAIL $1"
  echo "  $2"
  failed=1 judged=$((judged + 1))
}

for module in $top $kept_bases; do
  [[ " $jobs " == *" $module "* ]] || continue
  name=equiv-$lanes-$module
  dir=$out/$module
  rm -rf "$dir" && mkdir -p "$dir/in"
  if ! path=$(path_of "$module"); then
    refused "$name" "no path from $top to $module"
    continue
  fi
  boxes=() boxed=() split=""
  for other in $kept; do
    [[ " $path " != *" $other "* ]] || continue
    boxed+=("$other")
    [[ " ${boxes[*]} " == *" $(base_of "$other") "* ]] || boxes+=(--blackbox "$(base_of "$other")")
    for inside in $path; do
      [ "$(base_of "$inside")" != "$(base_of "$other")" ] || split=$other
    done
  done
  if [ -n "$split" ]; then
    refused "$name" "$(base_of "$split") has variants both inside and outside the job"
    continue
  fi

  # golden: the design with the other kept modules as boxes
  if ! gatesyn ref --top $top "${lanes_arg[@]}" -D RGL_USE_MACROS --empty-blackboxes "${boxes[@]}" \
    --findings "$dir/in/ref.findings" -o "$dir/in/ref.v" "${macro_ports[@]}" "${rtl[@]}" >"$dir/ref.log" 2>&1; then
    refused "$name" "no reference, $dir/ref.log"
    continue
  fi
  # The boxes are the kept modules alone: macros come from their Liberty files.
  golden="'in/ref.v'" candidate="'in/net.v'"
  awk -v kept=" $kept_bases " '
    /^\(\*/ && !keep { held = held $0 "\n"; next }
    $1 == "module" { name = $2; sub(/\(.*/, "", name); keep = index(kept, " " name " ") > 0
                     if (keep) printf "%s", held
                     held = ""; seen = 1 }
    keep || !seen { print }
    $1 == "endmodule" { keep = 0 }
  ' "$dir/in/ref.v.boxes" >"$dir/in/boxes.v" 2>/dev/null
  if grep -q '^module' "$dir/in/boxes.v"; then
    golden+=", 'in/boxes.v'" candidate+=", 'in/boxes.v'"
  fi

  # candidate: the netlist's modules on the path, the standard cells and macros from Liberty
  awk -v want=" $path " -v boxed=" ${boxed[*]} " '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); keep = index(want, " " name " ") > 0 }
    keep && index($1, "$") > 0 && index(boxed, " " $1 " ") > 0 { base = $1; sub(/\$.*/, "", base); sub(/[^ ]+/, base) }
    keep { print }
    $1 == "endmodule" { keep = 0 }
  ' "$net" >"$dir/in/net.v"

  {
    echo "input_paths:"
    echo "  - [$golden]"
    echo "  - [$candidate]"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files:"
    printf '  - %s\n' "${cell_libs[@]}" "${macro_libs[@]}"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
  } >"$dir/job.yaml"
  run "$name" "$dir" "$(cells $(for inside in $path; do [ "$(base_of "$inside")" != "$module" ] || echo "$inside"; done))"
done

# Every job asked for has a result.
asked=$(echo $jobs | wc -w)
if [ $judged -ne "$asked" ]; then
  echo "FAIL equiv-$lanes"
  echo "  $judged of $asked jobs judged"
  failed=1
fi
exit $failed
