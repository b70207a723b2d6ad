#!/bin/sh
# Usage: run_model.sh MODEL.m NAME EXPECT [CONST=VALUE ...]
# Checks MODEL.m with rumur, with the named constants changed, in
# $BUILD/NAME, on MODEL_THREADS threads (0, the default, for all). EXPECT is "pass" (no error may be found) or the text of the
# error the variant must find. Prints PASS or FAIL NAME with the state count.
set -u
model=$1
name=$2
expect=$3
shift 3
build=${BUILD:-../build/replay/model}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"
src="$build/$name.m"
cp "$model" "$src"
for kv in "$@"; do
  key=${kv%%=*}
  value=${kv#*=}
  if ! grep -q "^  $key: " "$src"; then
    echo "FAIL $name: no constant $key"
    exit 1
  fi
  sed -i "s/^  $key: [^;]*;/  $key: $value;/" "$src"
done
rumur --value-type int32_t --pack-state off --threads "${MODEL_THREADS:-0}" "$src" --output "$build/$name.c" || { echo "FAIL $name: rumur"; exit 1; }
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || { echo "FAIL $name: cc"; exit 1; }
start=$(date +%s)
timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
rc=$?
took=$(( $(date +%s) - start ))
states=$(grep -E '^[[:space:]]+[0-9]+ states, ' "$build/$name.log" | awk '{print $1}')
if [ $rc -eq 124 ]; then
  echo "FAIL $name: not finished in $limit s"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ $rc -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    echo "PASS $name: ${states:-?} states, $took s"
    exit 0
  fi
  echo "FAIL $name: $(grep -A2 'error trace for' "$build/$name.log" | tail -1 | sed 's/^[[:space:]]*//')"
  exit 1
fi
if [ $rc -ne 0 ] && grep -A2 'error trace for' "$build/$name.log" | grep -qF "$expect"; then
  echo "PASS $name: counterexample found, ${states:-?} states, $took s"
  exit 0
fi
echo "FAIL $name: expected counterexample '$expect' not found"
exit 1
