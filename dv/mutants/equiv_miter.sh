#!/usr/bin/env bash
# ============================================================================
# equiv_miter.sh : prove a mutant equivalent by induction over a miter
# ============================================================================
# Usage: equiv_miter.sh ID [--table FILE] [--build DIR]
set -uo pipefail
shopt -u patsub_replacement 2> /dev/null || true
export LC_ALL=C
cd "$(dirname "$0")/../.."
root=$(pwd)

id=$1
shift
table=dv/mutants/mutants.tsv
build=build
while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    *) echo "equiv_miter.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
case $build in /*) ;; *) build=$root/$build ;; esac
case $table in /*) ;; *) table=$root/$table ;; esac

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "equiv_miter.sh: no row $id in $table" >&2; exit 1; }
IFS=$'\x1f' read -r _ _ _ file _ _ new _ _ <<< "${row//$'\t'/$'\x1f'}"
top=$(awk '/^module / {print $2; exit}' "$file")
harness=dv/mutants/${top}_equiv.sv
[ -f "$harness" ] || { echo "equiv_miter.sh: no harness $harness" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Mutated copy under its own module name
# ----------------------------------------------------------------------------
at=$(dv/mutants/run.sh "$id" --locate --table "$table" --build "$build" | awk -v id="$id" '$1 == id && $2 == "at" {print $3}')
at=${at##*:}
[ -n "$at" ] || { echo "equiv_miter.sh: $id has no line to mutate" >&2; exit 1; }
dir=$build/mutants/${id}_miter
rm -rf "$dir"
mkdir -p "$dir"
NEW_TEXT=$new awk -v n="$at" 'FNR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next } { print }' \
  "$file" | sed "s/^module $top\$/module ${top}_mutant/" > "$dir/${top}_mutant.sv"
cmp -s "$file" "$dir/${top}_mutant.sv" && { echo "equiv_miter.sh: $id changed nothing" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Registers without a reset start at zero in both copies, so that only the
# mutated line can tell them apart. The harness gets the row as ROW, which
# selects the induction invariants that the row needs. Every proof has the
# same depth and wall-clock limit, and a proof that reaches the limit fails.
depth=4
limit=300
# A harness may come with netlist changes of its own, run before the proof
netlist=$root/dv/mutants/${top}_equiv.ys
files=$(ls rtl/*_pkg.sv rtl/bya_*.sv | awk '!seen[$0]++' | grep -v -x "rtl/bya_dcls.sv")
files="$files dv/mutants/bya_miter.sv $dir/${top}_mutant.sv $harness"
{
  printf '[options]\nmode prove\ndepth %s\n\n[engines]\nsmtbmc yices\n\n[script]\n' "$depth"
  printf 'read_slang --top %s_equiv -G ROW="%s"' "$top" "$id"
  for f in $files; do printf ' %s' "$(basename "$f")"; done
  printf '\nprep -top %s_equiv\nmemory_map\nopt_clean\nasync2sync\nsetundef -zero -init\n' "$top"
  [ ! -f "$netlist" ] || grep -v '^#' "$netlist"
  printf '\n[files]\n'
  for f in $files; do
    case $f in /*) echo "$f" ;; *) echo "$root/$f" ;; esac
  done
} > "$dir/equiv.sby"
start=$(date +%s)
(cd "$dir" && timeout "$limit" sby -f equiv.sby > sby.log 2>&1)
rc=$?
seconds=$(($(date +%s) - start))
if grep -q 'DONE (PASS' "$dir/sby.log"; then
  echo "$id equivalent (${top}, miter, ${seconds} s)"
  exit 0
fi
# A counterexample from reset shows a difference only where the output
# compare failed; a failed invariant of the harness decides nothing
if grep -q 'DONE (FAIL' "$dir/sby.log"; then
  failed=$(grep -E 'summary: +failed assertion .* at [^ ]+:' "$dir/sby.log" |
    sed -E 's/.* at ([^:]*):.*/\1/' | sort -u)
  if [ "$failed" = bya_miter.sv ]; then
    echo "$id not equivalent (${top}, miter, ${seconds} s), counterexample in $dir/equiv"
    exit 1
  fi
  echo "$id undecided: an invariant of the harness failed ($(echo $failed)), see $dir/sby.log"
  exit 2
fi
if [ $rc = 124 ]; then
  echo "$id undecided: the miter ($top) passed its limit of $limit s, see $dir/sby.log"
elif grep -q 'DONE (UNKNOWN' "$dir/sby.log"; then
  echo "$id undecided: the induction of the miter ($top) did not close at depth $depth, see $dir/sby.log"
else
  echo "$id undecided: the miter ($top) did not finish, see $dir/sby.log"
fi
exit 2
