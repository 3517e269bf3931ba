#!/usr/bin/env bash
# Run one Murphi model with rumur
set -euo pipefail

if [ $# -ne 4 ] && [ $# -ne 6 ]; then
  echo "usage: run_model.sh MODEL BUILD_DIR NAME pass|ERROR_TEXT [CONSTANT VALUE]"
  exit 1
fi

model=$1
build=$2
name=$3
expect=$4
constant=${5:-}
value=${6:-}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}

command -v rumur > /dev/null || { echo "model: $name: rumur not found (apt-get install rumur)"; exit 1; }
mkdir -p "$build"
source_file=$build/$name.m
log=$build/$name.log

# Override one constant for a variant
if [ -n "$constant" ]; then
  sed -E "s/^(  $constant: )[^;]+;/\1$value;/" "$model" > "$source_file"
  grep -q "^  $constant: $value;" "$source_file" || { echo "model: $name: constant $constant not found"; exit 1; }
else
  cp "$model" "$source_file"
fi

echo "model: $name: generating and compiling"
rumur --quiet --threads "$threads" --value-type int16_t "$source_file" --output "$build/$name.c"
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

echo "model: $name: running (limit ${limit}s)"
start=$(date +%s)
status=0
timeout "$limit" "$build/$name" > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
summary=$(grep -A2 'State Space Explored' "$log" | grep 'states' | sed -E 's/^[[:space:]]+//' || true)

if [ "$status" -eq 124 ]; then
  echo "model: $name: FAILED, no result within ${limit}s"
  exit 1
fi
if [ -z "$summary" ]; then
  echo "model: $name: FAILED, the run did not complete (exit $status), see $log"
  exit 1
fi
if [ "$expect" = pass ]; then
  grep 'not hit' "$log" | sed -E "s/^[[:space:]]*/model: $name: /" || true
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$log" && ! grep -q 'not hit' "$log"; then
    echo "model: $name: passed, $summary (${seconds}s wall)"
    exit 0
  fi
  grep -A2 'error trace for the error' "$log" | tail -1 | sed "s/^[[:space:]]*/model: $name: /" || true
  echo "model: $name: FAILED, see $log"
  exit 1
fi

# A variant must stop on its own counterexample
if grep -A2 'error trace for the error' "$log" | grep -qF "$expect"; then
  echo "model: $name: counterexample found as expected ($expect)"
  exit 0
fi
echo "model: $name: FAILED, expected the error \"$expect\", see $log"
exit 1
