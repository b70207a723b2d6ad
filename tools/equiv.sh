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
# EQUIV_BUDGET is the wall-clock budget of each job in seconds.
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
top=rgl_link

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
kept=$(cut -d' ' -f1 "$out/parents.txt" | tr '\n' ' ')
[ -n "$kept" ] || { echo "FAIL equiv-$lanes"; echo "  the netlist keeps no module below $top"; exit 1; }
if [ "$(cut -d' ' -f1 "$out/parents.txt" | uniq -d)" ]; then
  echo "FAIL equiv-$lanes"
  echo "  a kept module has several parents: $(cut -d' ' -f1 "$out/parents.txt" | uniq -d | tr '\n' ' ')"
  exit 1
fi
path_of() {
  local module=$1 path=$1
  while [ "$module" != "$top" ]; do
    module=$(awk -v m="$module" '$1 == m { print $2 }' "$out/parents.txt")
    [ -n "$module" ] || return 1
    path="$module $path"
  done
  echo "$path"
}
jobs=${EQUIV_JOBS:-$kept $top}

# cells MODULE: the cell instances of one module of the netlist, as
# synthesis writes them or as the router does (after layout)
cells() {
  awk -v m="$1" '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); inside = name == m; next }
    inside && /^ +[A-Za-z_][A-Za-z0-9_]* +[^ ]+ +\(/ && $1 !~ /^(input|output|inout|wire|assign)$/ { count++ }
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

for module in $top $kept; do
  [[ " $jobs " == *" $module "* ]] || continue
  name=equiv-$lanes-$module
  dir=$out/$module
  rm -rf "$dir" && mkdir -p "$dir/in"
  if ! path=$(path_of "$module"); then
    refused "$name" "no path from $top to $module"
    continue
  fi
  boxes=()
  for other in $kept; do
    [[ " $path " == *" $other "* ]] || boxes+=(--blackbox "$other")
  done

  # golden: the design with the other kept modules as boxes
  if ! gatesyn ref --top $top -G LANES="$lanes" -D RGL_USE_MACROS --empty-blackboxes "${boxes[@]}" \
    --findings "$dir/in/ref.findings" -o "$dir/in/ref.v" "${macro_ports[@]}" "${rtl[@]}" >"$dir/ref.log" 2>&1; then
    refused "$name" "no reference, $dir/ref.log"
    continue
  fi
  # The boxes are the kept modules alone: macros come from their Liberty files.
  golden="'in/ref.v'" candidate="'in/net.v'"
  awk -v kept=" $kept " '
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
  awk -v want=" $path " '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); keep = index(want, " " name " ") > 0 }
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
  run "$name" "$dir" "$(cells "$module")"
done

# Every job asked for has a result.
asked=$(echo $jobs | wc -w)
if [ $judged -ne "$asked" ]; then
  echo "FAIL equiv-$lanes"
  echo "  $judged of $asked jobs judged"
  failed=1
fi
exit $failed
