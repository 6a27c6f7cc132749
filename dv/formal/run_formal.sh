#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run SymbiYosys tasks and state each verdict
# ============================================================================
# Usage: run_formal.sh ci|full TIMEOUT JOBS KIND_DEPTH FILE:TASK ...
set -uo pipefail
export LC_ALL=C

kind=$1
limit=$2
jobs=$3
kind_depth=$4
shift 4
cd "$(dirname "$0")"
formal_dir=$(pwd)
build=${FORMAL_BUILD:-$formal_dir/../../build/formal}
mkdir -p "$build"
export kind limit kind_depth formal_dir build

# ----------------------------------------------------------------------------
# One task
# ----------------------------------------------------------------------------
# Only a log that ends in DONE (PASS counts. An error, a failed assertion, an
# unknown result or a time-out fails, and a full proof that neither engine
# decides is reported as not proved.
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
  elif [ "$kind" = full ]; then
    verdict="NOT PROVED $file $task: engine of the file $status after $seconds s"
  else
    verdict="FAIL $file $task: $what, $status after $seconds s$(grep -m1 -o 'Assert failed in .*' "$log" | sed 's/^/, /')"
  fi

  # Second engine of a full proof: k-induction on the same script
  if [ "$kind" = full ] && [ "$status" != PASS ]; then
    local induction=$build/${file}_${task}_kind
    mkdir -p "$induction"
    awk -v depth="$kind_depth" -v dir="$formal_dir" '
      /^\[options\]/ { print; print "mode prove"; print "depth " depth; section = "options"; next }
      /^\[engines\]/ { print; print "smtbmc yices"; section = "engines"; next }
      /^\[files\]/   { print; section = "files"; next }
      /^\[/          { print; section = ""; next }
      section == "options" && ($1 == "mode" || $1 == "depth") { next }
      section == "engines" { next }
      section == "files" && NF { print ($1 ~ /^\// ? $1 : dir "/" $1); next }
      { print }' <<< "$config" > "$induction/proof.sby"
    start=$(date +%s)
    (cd "$induction" && timeout "$limit" sby -f proof.sby) > "$induction.out" 2>&1
    rc=$?
    seconds=$(( $(date +%s) - start ))
    status=$(run_status "$induction.out" $rc)
    if [ "$status" = PASS ]; then
      verdict="PASS $file $task: full proof by $kind_depth-induction ($seconds s)"
    else
      verdict="$verdict, $kind_depth-induction $status after $seconds s"
    fi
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
done | tee "$build/summary_$kind.txt"
passed=$(grep -c '^PASS' "$build/summary_$kind.txt")
failed=$(grep -c -v '^PASS' "$build/summary_$kind.txt")
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
