#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run a test list in parallel and summarise
# ============================================================================
# Usage: run_tests.sh LABEL LIST KNOWN LOGDIR JOBS COMMAND
# COMMAND is a shell template in which {test} and {seed} are replaced.
set -u

label=$1
list=$2
known=$3
logdir=$4
jobs=$5
template=$6

mkdir -p "$logdir"
if [ ! -s "$list" ]; then
  echo "$label: test list $list is missing or empty"
  exit 1
fi

# Run every listed test
export TEMPLATE="$template" LOGDIR="$logdir"
export RUN_ONE='
  test=$0
  seed=$1
  cmd=${TEMPLATE//\{test\}/$test}
  cmd=${cmd//\{seed\}/$seed}
  log="$LOGDIR/${test}_${seed}.log"
  timeout "${TEST_WALL_LIMIT:-900}" bash -c "$cmd" > "$log" 2>&1
  echo $? > "$log.rc"
'
grep -v -E '^\s*(#|$)' "$list" | while read -r test seed _; do
  echo "bash -c \"\$RUN_ONE\" $test ${seed:-1}"
done | "$(dirname "$0")/run_jobs.sh" "$jobs"

# Results, with the unexpected failures also listed in the log folder
: > "$logdir/failed.txt"
passed=0
failed=0
known_failed=0
unexpected_pass=0
while read -r test seed _; do
  seed=${seed:-1}
  log="$logdir/${test}_${seed}.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo missing)
  if [ "$rc" = "0" ] && grep -q "^TEST PASSED: $test\$" "$log" && ! grep -q "^TEST FAILED" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  is_known=0
  # A known failure names a test, and a seed too when only that seed fails
  if [ -f "$known" ] && grep -v -E '^\s*#' "$known" |
       grep -q -E "^$test(\s+$seed)?(\s+[^0-9]|\s*\$)"; then
    is_known=1
  fi
  grep '^MEASURE ' "$log" 2>/dev/null | sed "s/^/$label $test: /"
  if [ $result = PASS ]; then
    passed=$((passed + 1))
    [ $is_known = 1 ] && unexpected_pass=$((unexpected_pass + 1)) && echo "$label XPASS $test seed $seed (listed as a known failure)"
    echo "$label PASS $test seed $seed"
  elif [ $is_known = 1 ]; then
    known_failed=$((known_failed + 1))
    echo "$label KNOWN-FAIL $test seed $seed (rc $rc, log $log)"
  else
    failed=$((failed + 1))
    echo "$test $seed" >> "$logdir/failed.txt"
    echo "$label FAIL $test seed $seed (rc $rc, log $log)"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
done < <(grep -v -E '^\s*(#|$)' "$list")

echo "$label known failures, not counted below: $known_failed"
echo "$label listed as known failures but passed: $unexpected_pass"
echo "$label: $passed passed, $failed failed"
[ $failed = 0 ]
