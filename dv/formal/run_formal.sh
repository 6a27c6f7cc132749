#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run SymbiYosys tasks and state each verdict
# ============================================================================
# Usage: run_formal.sh TIMEOUT JOBS FILE:TASK ...
set -uo pipefail
export LC_ALL=C

limit=$1
jobs=$2
shift 2
[ $# -gt 0 ] || { echo "run_formal.sh: no tasks"; exit 1; }
cd "$(dirname "$0")"
formal_dir=$(pwd)
build=${FORMAL_BUILD:-$formal_dir/../../build/formal}
mkdir -p "$build"
export limit formal_dir build

# ----------------------------------------------------------------------------
# One task
# ----------------------------------------------------------------------------
# Only a log that ends in DONE (PASS counts. An error, a failed assertion, an
# unknown result or a time-out fails.
# Status of a finished run: the verdict of its log, else how it ended
run_status() {
  local log=$1 rc=$2 status
  status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | sed 's/DONE (//')
  if [ -z "$status" ]; then
    if [ "$rc" = 124 ]; then status=TIMEOUT; else status="ERROR (exit $rc)"; fi
  fi
  echo "$status"
}
export -f run_status

run_task() {
  local job=$1 file task config mode depth what log start status seconds verdict rc
  file=${job%%:*}
  task=${job##*:}
  log=$build/${file}_${task}.out
  config=$(sby --dumpcfg "$file.sby" "$task" 2> /dev/null) || {
    echo "FAIL $file $task: no such task" > "$build/${file}_${task}.verdict"
    return
  }
  option() {
    awk -v key="$1" '/^\[options\]/ {inside = 1; next} /^\[/ {inside = 0} inside && $1 == key {print $2}' <<< "$config"
  }
  mode=$(option mode)
  depth=$(option depth)
  depth=${depth:-20}
  case $mode in
    bmc)   what="bounded, depth $depth" ;;
    prove) what="full proof" ;;
    cover) what="cover, depth $depth" ;;
    *)     what="mode $mode" ;;
  esac

  # Tasks of one file run side by side, so each gets its own folder and
  # status database; a shared database fails under concurrent writes.
  start=$(date +%s)
  mkdir -p "$build/$task"
  timeout "$limit" sby -f --prefix "$build/$task/$file" "$file.sby" "$task" > "$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  status=$(run_status "$log" $rc)
  if [ "$status" = PASS ]; then
    verdict="PASS $file $task: $what ($seconds s)"
  else
    verdict="FAIL $file $task: $what, $status after $seconds s$(grep -m1 -o 'Assert failed in .*' "$log" | sed 's/^/, /')"
  fi
  echo "$verdict" > "$build/${file}_${task}.verdict"
}
export -f run_task

# ----------------------------------------------------------------------------
# All tasks and the summary
# ----------------------------------------------------------------------------
for job in "$@"; do rm -f "$build/${job%%:*}_${job##*:}.verdict"; done
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_task "$1"' _ {}

for job in "$@"; do
  verdict_file=$build/${job%%:*}_${job##*:}.verdict
  if [ -s "$verdict_file" ]; then
    verdict=$(cat "$verdict_file")
  else
    verdict="FAIL ${job%%:*} ${job##*:}: no verdict"
  fi
  echo "$verdict"
done | tee "$build/summary.txt"
passed=$(grep -c '^PASS' "$build/summary.txt")
failed=$(grep -c -v '^PASS' "$build/summary.txt")
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
