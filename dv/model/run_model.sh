#!/usr/bin/env bash
# ============================================================================
# run_model.sh : build and run one Murphi model
# ============================================================================
# usage: run_model.sh MODEL BUILD_DIR [SWITCH EXPECTED_MESSAGE]
set -euo pipefail

model=$1
build=$2
switch=${3:-}
expect=${4:-}
: "${RUMUR:=rumur}"
: "${MODEL_CC:=cc}"
: "${MODEL_CFLAGS:=-O2 -mcx16}"
: "${MODEL_TIMEOUT:=300}"
: "${MODEL_THREADS:=2}"

name=$(basename "$model" .m)
if [[ -n $switch ]]; then
  name=${name}_no_${switch,,}
fi
mkdir -p "$build"
src=$build/$name.m
log=$build/$name.log

# Turn one design rule off in a copy of the model
cp "$model" "$src"
if [[ -n $switch ]]; then
  sed -i "s/^\(  $switch *\): true;/\1: false;/" "$src"
  grep -q "^  $switch *: false;" "$src" || { echo "FAIL $name: switch $switch not found"; exit 1; }
fi

# Generate, compile, run
"$RUMUR" --threads "$MODEL_THREADS" --deadlock-detection stuck -o "$build/$name.c" "$src"
$MODEL_CC $MODEL_CFLAGS -o "$build/$name" "$build/$name.c" -lpthread
start=$(date +%s)
status=0
timeout "$MODEL_TIMEOUT" "$build/$name" > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$log" | tail -1 | awk '{print $1}' || true)

if [[ $status -eq 124 ]]; then
  echo "FAIL $name: timed out after ${MODEL_TIMEOUT} s"
  exit 1
fi

# Clean run: no error, every cover point hit
if [[ -z $switch ]]; then
  if [[ $status -ne 0 ]] || ! grep -q 'No error found' "$log"; then
    echo "FAIL $name: $(grep -m1 -E 'failed|Invariant|Deadlock|error' "$log" || echo "exit $status")"
    exit 1
  fi
  if grep -q 'not hit' "$log"; then
    echo "FAIL $name: $(grep 'not hit' "$log" | tr -s '\t ' ' ')"
    exit 1
  fi
  echo "PASS $name: ${states:-?} states in ${seconds} s"
  exit 0
fi

# Switched-off rule: the known counterexample must come back
if grep -q "$expect" "$log"; then
  echo "PASS $name: counterexample found (${expect})"
  exit 0
fi
echo "FAIL $name: expected \"$expect\", got: $(grep -m1 -E 'failed|No error' "$log" || echo "exit $status")"
exit 1
