#!/usr/bin/env bash
# ============================================================================
# run.sh : apply one mutant to a copy and run its tests
# ============================================================================
# Usage: run.sh ID | base BENCH [--from LOGDIR] [--table FILE] [--build DIR] [--remove REASON] [--locate] [--bench]
set -uo pipefail
shopt -u patsub_replacement 2> /dev/null || true
export LC_ALL=C
cd "$(dirname "$0")/../.."
root=$(pwd)

id=$1
shift
bench_arg=""
if [ "$id" = base ]; then
  bench_arg=$1
  shift
fi
table=dv/mutants/mutants.tsv
build=build
remove_reason=""
locate_only=0
bench_only=0
from=""
while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --remove) remove_reason=$2; shift 2 ;;
    --locate) locate_only=1; shift ;;
    --bench) bench_only=1; shift ;;
    --from) from=$2; shift 2 ;;
    *) echo "run.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
case $build in /*) ;; *) build=$root/$build ;; esac
case $table in /*) ;; *) table=$root/$table ;; esac

# ----------------------------------------------------------------------------
# Settings from the Makefile, with the same defaults
# ----------------------------------------------------------------------------
verilator=${VERILATOR:-verilator}
jobs=${JOBS:-$(nproc)}
build_flags=${MUTANT_VL_BUILD_FLAGS:---binary --timing --assert -j $jobs -O2 --x-assign unique \
--x-initial unique -Wno-fatal -Wno-lint -Wno-style --error-limit 50}
run_flags=${MUTANT_VL_RUN_FLAGS:-+verilator+rand+reset+2 +verilator+seed+\{seed\}}
known=${KNOWN:-dv/tests/known_failures.list}
export TEST_WALL_LIMIT=${MUTANT_WALL_LIMIT:-600}

# With a compiler cache only the changed module compiles anew. Paths are
# taken relative to each copy, so that the copies share cache entries.
if command -v ccache > /dev/null; then
  export OBJCACHE=${OBJCACHE:-ccache}
fi

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
# Copy of the repository without build output or history
# Every build folder at the top is left out, not only build/, because a
# worktree can hold several and the copies go into one of them.
make_copy() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  tar -C "$root" --exclude='./build*' --exclude=./.git -cf - . | tar -C "$dest" -xf -
}

# Units of the sensor voter and of the current-loop controller, each block
# with its own bench
voter_units=" capture frame_seq vote drift regs "
foc_units=" foc_capture foc_seq foc_pwm foc_step foc_regs "

# Bench of a unit: its own, if it has one with a test list, else the top
# The CORDIC has a self-contained unit bench, which the controller's other
# units lack.
bench_of() {
  if [[ $voter_units == *" $1 "* ]]; then echo voter
  elif [[ $foc_units == *" $1 "* ]]; then echo foc
  elif [ "$1" = foc_cordic ]; then echo foc_cordic
  elif [ -f "dv/unit/$1/tb.f" ] && [ -s "dv/unit/$1/tests.list" ]; then echo "$1"
  else echo top; fi
}

# Top module and file lists of a bench
# The voter's bench is built with four groups, as its make test builds it,
# and the controller's with three axes
voter_groups=4
foc_axes=3
bench_top() {
  case $1 in
    top)   echo bya_tb ;;
    *)     echo "bya_$1_tb" ;;
  esac
}
bench_sources() {
  case $1 in
    top)   echo "-f rtl/bya_dcls.f -f rtl/bya_dcls_chk.f -f dv/tb/bya_tb.f" ;;
    voter) echo "+define+BYA_VOTER_GROUPS=$voter_groups -f rtl/bya_voter.f -f rtl/bya_voter_chk.f" \
                "-f dv/voter/tb/bya_voter_tb.f" ;;
    foc)   echo "+define+BYA_FOC_AXES=$foc_axes -f rtl/bya_foc.f -f rtl/bya_foc_chk.f" \
                "-f dv/foc/tb/bya_foc_tb.f" ;;
    foc_cordic) echo "-f dv/foc/unit/cordic/tb.f" ;;
    *)     echo "-f rtl/bya_dcls.f -f rtl/bya_dcls_chk.f -f dv/unit/$1/tb.f" ;;
  esac
}
known_of() {
  case $1 in
    voter)          echo "${VOTER_KNOWN:-dv/voter/known_failures.list}" ;;
    foc|foc_cordic) echo "${FOC_KNOWN:-dv/foc/known_failures.list}" ;;
    *)              echo "$known" ;;
  esac
}

# The simulator runs a bench when MUTANT_SIM_RUN is set, unless
# MUTANT_VL_BENCHES names the bench for Verilator
on_simulator() {
  [ -n "${MUTANT_SIM_RUN:-}" ] && [[ " ${MUTANT_VL_BENCHES:-} " != *" $1 "* ]]
}

# Build a bench inside a copy; 0 when it built
# On the simulator, which compiles at each run, the build step is its
# elaboration check alone.
build_bench() {
  local dir=$1 bench=$2 top sources check
  top=$(bench_top "$bench")
  sources=$(bench_sources "$bench")
  mkdir -p "$dir/obj"
  if on_simulator "$bench"; then
    check=${MUTANT_SIM_CHECK//\{top\}/$top}
    # shellcheck disable=SC2086
    (cd "$dir" && $check $sources) > "$dir/build.log" 2>&1
    return
  fi
  # shellcheck disable=SC2086
  (cd "$dir" && CCACHE_BASEDIR=$dir $verilator $build_flags --Mdir obj/$top -o V$top --top-module $top \
    $sources) > "$dir/build.log" 2>&1
}

# Run a test list inside a copy; prints the runner's lines
run_bench() {
  local dir=$1 bench=$2 list=$3 top command
  top=$(bench_top "$bench")
  if on_simulator "$bench"; then
    command="${MUTANT_SIM_RUN//\{top\}/$top} $(bench_sources "$bench") +TEST={test} +SEED={seed}"
  else
    command="obj/$top/V$top +TEST={test} +SEED={seed} $run_flags"
  fi
  (cd "$dir" && dv/scripts/run_tests.sh "mutant-$bench" "$list" "$(known_of "$bench")" logs "$jobs" "$command")
}

# The top-level list is every top_tests*.list, joined inside the copy, and
# the voter's is the lists of its make test
list_of() {
  if [ "$1" = top ]; then
    cat "$root"/dv/tests/top_tests*.list > "$2/top_tests_all.list"
    echo top_tests_all.list
  elif [ "$1" = voter ]; then
    # shellcheck disable=SC2086
    (cd "$root" && cat ${MUTANT_VOTER_LISTS:-dv/voter/tests.list dv/voter/directed.list dv/voter/cover.list}) \
      > "$2/voter_tests_all.list"
    echo voter_tests_all.list
  elif [ "$1" = foc ]; then
    # shellcheck disable=SC2086
    (cd "$root" && cat ${MUTANT_FOC_LISTS:-dv/foc/tests.list}) > "$2/foc_tests_all.list"
    echo foc_tests_all.list
  elif [ "$1" = foc_cordic ]; then
    echo dv/foc/unit/cordic/tests.list
  else
    echo "dv/unit/$1/tests.list"
  fi
}

# ============================================================================
# Baseline of a bench
# ============================================================================
# Tests that fail on an unchanged copy are not taken as kills. With --from,
# the failures are those of a run of the bench's list on the same sources
# and simulator, such as make test's, in which every test must have run.
if [ "$id" = base ] && [ -n "$from" ]; then
  dir=$build/mutants/base_$bench_arg
  rm -rf "$dir"
  mkdir -p "$dir"
  list=$(list_of "$bench_arg" "$dir")
  [ -f "$dir/$list" ] && list=$dir/$list
  [ -f "$from/failed.txt" ] || { echo "run.sh: base $bench_arg: $from holds no finished run"; exit 1; }
  while read -r test seed _; do
    [ -f "$from/${test}_${seed:-1}.log.rc" ] || { echo "run.sh: base $bench_arg: $test seed ${seed:-1} not run in $from"; exit 1; }
  done < <(grep -v -E '^\s*(#|$)' "$list")
  cp "$from/failed.txt" "$dir/failed.txt"
  echo "run.sh: baseline of $bench_arg taken from $from, $(wc -l < "$dir/failed.txt") failed"
  exit 0
fi
if [ "$id" = base ]; then
  dir=$build/mutants/base_$bench_arg
  make_copy "$dir"
  build_bench "$dir" "$bench_arg" || { tail -20 "$dir/build.log"; echo "run.sh: base $bench_arg does not build"; exit 1; }
  run_bench "$dir" "$bench_arg" "$(list_of "$bench_arg" "$dir")" > "$dir/run.txt"
  grep -E "^mutant-$bench_arg FAIL " "$dir/run.txt" | awk '{print $3 " " $5}' > "$dir/failed.txt"
  echo "run.sh: baseline $(tail -1 "$dir/run.txt")"
  rm -rf "$dir/obj"
  exit 0
fi

# ============================================================================
# One mutant
# ============================================================================
[ -f "$table" ] || { echo "run.sh: no table $table" >&2; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "run.sh: no row $id in $table" >&2; exit 1; }
# Tabs are whitespace to read, so empty columns are split on a unit separator
IFS=$'\x1f' read -r _ unit _ file line old new test _ <<< "${row//$'\t'/$'\x1f'}"

# Record a result, or move the row to removed.tsv when it does not build or
# when it is removed by hand
# Rows run in parallel, so every write to the table holds its lock and
# replaces the file in one step, and a row read never sees it half written
set_result() {
  local result=$1 caught=$2 tmp
  [ $locate_only = 0 ] || return 0
  mkdir -p "$build/mutants"; exec {lock}> "$build/mutants/table.lock"
  flock "$lock"
  tmp=$(mktemp "$table.XXXXXX")
  awk -F'\t' -v OFS='\t' -v id="$id" -v r="$result" -v t="$caught" \
    '$1 == id {$8 = t; $9 = r} {print}' "$table" > "$tmp" && chmod 644 "$tmp" && mv "$tmp" "$table"
  rm -f "$tmp"
  exec {lock}>&-
}
remove_row() {
  local reason=$1 removed tmp
  mkdir -p "$build/mutants"; exec {lock}> "$build/mutants/table.lock"
  flock "$lock"
  removed=$(dirname "$table")/removed.tsv
  [ -f "$removed" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\treason\n' > "$removed"
  awk -F'\t' -v OFS='\t' -v id="$id" -v why="$reason" '$1 == id {$8 = why; NF = 8; print}' \
    "$table" >> "$removed"
  tmp=$(mktemp "$table.XXXXXX")
  awk -F'\t' -v id="$id" '$1 != id' "$table" > "$tmp" && chmod 644 "$tmp" && mv "$tmp" "$table"
  rm -f "$tmp"
  exec {lock}>&-
}

# Bench that the row runs on, or none for a row closed by equivalence
if [ $bench_only = 1 ]; then
  if [[ $test == equiv:* || $test == miter:* ]]; then echo none
  elif [ -n "$test" ]; then echo "${test%%:*}"
  else bench_of "$unit"; fi
  exit 0
fi

# A row leaves the table only by hand, with the reason
if [ -n "$remove_reason" ]; then
  remove_row "$remove_reason"
  echo "$id removed: $remove_reason"
  exit 0
fi

# ----------------------------------------------------------------------------
# Find the line by its old text
# ----------------------------------------------------------------------------
# The RTL changes between runs, so the line number is only a hint. A text
# found once is taken wherever it now stands. A text found several times is
# taken at the same occurrence as in the file the row was drawn from, which
# git still holds. A text that is gone is reported and the row stays until
# it is removed with --remove.
moves=$build/mutants/moves.txt
mkdir -p "$build/mutants"
occurrences() {
  awk -v old="$old" '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) } text == old { print FNR }'
}
[ -f "$file" ] || { set_result line-gone ""; echo "$id line gone: $file is missing" | tee -a "$moves"; exit 0; }
mapfile -t found < <(occurrences < "$file")
if [ ${#found[@]} -eq 0 ]; then
  set_result line-gone ""
  echo "$id line gone: $file no longer holds '$old'" | tee -a "$moves"
  exit 0
elif [ ${#found[@]} -eq 1 ]; then
  at=${found[0]}
else
  # Occurrence in the version of the file at the first commit where the row
  # held its present file and line, so a row placed again by hand keeps its
  # new place
  drawn_at=""
  if git -C "$root" rev-parse --git-dir > /dev/null 2>&1; then
    for commit in $(git -C "$root" log --reverse --format=%H -- "${table#"$root"/}"); do
      if git -C "$root" show "$commit:${table#"$root"/}" 2> /dev/null |
        awk -F'\t' -v id="$id" -v f="$file" -v n="$line" '$1 == id && $4 == f && $5 == n {hit = 1} END {exit !hit}'; then
        drawn_at=$commit
        break
      fi
    done
  fi
  nth=""
  if [ -n "$drawn_at" ]; then
    nth=$(git -C "$root" show "$drawn_at:$file" 2> /dev/null | occurrences | grep -n -x "$line" | cut -d: -f1)
  elif printf '%s\n' "${found[@]}" | grep -q -x "$line"; then
    # Placed by hand and not yet committed: the line column names it
    nth=$(printf '%s\n' "${found[@]}" | grep -n -x "$line" | cut -d: -f1)
  fi
  if [ -z "$nth" ] || [ "$nth" -gt ${#found[@]} ]; then
    set_result line-ambiguous ""
    echo "$id ambiguous: '$old' stands ${#found[@]} times in $file" | tee -a "$moves"
    exit 0
  fi
  at=${found[$((nth - 1))]}
fi
if [ "$at" != "$line" ]; then
  echo "$id moved: $file:$line is now line $at" | tee -a "$moves"
fi
if [ $locate_only = 1 ]; then
  echo "$id at $file:$at"
  exit 0
fi

# A row proved equivalent is proved again on the current RTL, by the
# structural passes or by its miter harness
# A miter that finds no counterexample and no proof within its limit leaves
# the row undecided
if [[ $test == miter:* ]]; then
  "$root/dv/mutants/equiv_miter.sh" "$id" --table "$table" --build "$build"
  case $? in
    0) set_result equivalent "$test" ;;
    1) set_result not-equivalent "$test" ;;
    *) set_result undecided "$test" ;;
  esac
  exit 0
fi
if [[ $test == equiv:* ]]; then
  if "$root/dv/mutants/equiv.sh" "$id" --table "$table" --build "$build" --record; then
    exit 0
  fi
  set_result undecided "$test"
  exit 0
fi

# Apply to a copy
dir=$build/mutants/$id
make_copy "$dir"
NEW_TEXT=$new awk -v n="$at" 'FNR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next } { print }' \
  "$root/$file" > "$dir/$file"
if cmp -s "$root/$file" "$dir/$file"; then
  echo "run.sh: $id changed nothing in $file" >&2
  exit 1
fi
diff "$root/$file" "$dir/$file" > "$dir/mutant.diff"

bench=$(bench_of "$unit")
if [ -n "$test" ]; then
  bench=${test%%:*}
fi
# Baseline of the bench, once per build folder
base=$build/mutants/base_$bench/failed.txt
if [ ! -f "$base" ]; then
  "$root/dv/mutants/run.sh" base "$bench" --build "$build" || exit 1
fi

if ! build_bench "$dir" "$bench"; then
  remove_row "no build"
  echo "$id no-build ($bench), see $dir/build.log"
  exit 0
fi

# Tests: the one that caught it before, a list the row names, else the
# bench's list
if [[ $test == *.list ]]; then
  list=${test#*:}
  jobs=${MUTANT_LIST_JOBS:-3}
elif [ -n "$test" ]; then
  rest=${test#*:}
  printf '%s %s\n' "${rest%%:*}" "${rest#*:}" > "$dir/tests.list"
  list=tests.list
else
  # A whole list runs on more jobs than a single test, so that a survivor
  # does not hold up a parallel run
  list=$(list_of "$bench" "$dir")
  jobs=${MUTANT_LIST_JOBS:-3}
fi
run_bench "$dir" "$bench" "$list" > "$dir/run.txt"
rm -rf "$dir/obj"

# Verdict: a failed test kills, a wall-clock time-out decides nothing
caught=""
timed_out=0
crashed=0
while read -r _ verdict name _ seed rest; do
  [ "$verdict" = FAIL ] || continue
  grep -q -x "$name $seed" "$base" && continue
  if [[ $rest == "(rc 124,"* ]]; then
    timed_out=1
    continue
  fi
  # Only a self-check, an assertion or the cycle watchdog kills; a crash does not
  if ! grep -q -E '^TEST FAILED|^ERROR|[Aa]ssertion|\$error' "$dir/logs/${name}_${seed}.log"; then
    crashed=1
    continue
  fi
  caught="$bench:$name:$seed"
  break
done < <(grep -E "^mutant-$bench (FAIL|PASS) " "$dir/run.txt")

if ! grep -q -E "^mutant-$bench: [0-9]+ passed, [0-9]+ failed$" "$dir/run.txt"; then
  echo "run.sh: $id: the test run did not finish, see $dir/run.txt" >&2
  exit 1
fi
if [ -n "$caught" ]; then
  set_result killed "$caught"
  echo "$id killed by $caught"
elif [ $crashed = 1 ]; then
  set_result crashed "$test"
  echo "$id crashed (no self-check failed; neither kill nor pass), see $dir/logs"
elif [ $timed_out = 1 ]; then
  set_result timeout "$test"
  echo "$id timeout (wall clock; neither kill nor pass)"
else
  set_result survived "$test"
  echo "$id survived ($bench, $(tail -1 "$dir/run.txt"))"
fi
