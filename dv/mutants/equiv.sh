#!/usr/bin/env bash
# ============================================================================
# equiv.sh : prove a surviving mutant equivalent to its unit
# ============================================================================
# Usage: equiv.sh ID [--table FILE] [--build DIR] [--record]
set -uo pipefail
shopt -u patsub_replacement 2> /dev/null || true
export LC_ALL=C
cd "$(dirname "$0")/../.."
root=$(pwd)

id=$1
shift
table=dv/mutants/mutants.tsv
build=build
record=0
while [ $# -gt 0 ]; do
  case $1 in
    --table)  table=$2; shift 2 ;;
    --build)  build=$2; shift 2 ;;
    --record) record=1; shift ;;
    *) echo "equiv.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
case $build in /*) ;; *) build=$root/$build ;; esac
case $table in /*) ;; *) table=$root/$table ;; esac

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "equiv.sh: no row $id in $table" >&2; exit 1; }
IFS=$'\x1f' read -r _ _ _ file _ _ new _ _ <<< "${row//$'\t'/$'\x1f'}"

# ----------------------------------------------------------------------------
# Mutated copy of the one file
# ----------------------------------------------------------------------------
at=$(dv/mutants/run.sh "$id" --locate --table "$table" --build "$build" | awk -v id="$id" '$1 == id && $2 == "at" {print $3}')
at=${at##*:}
[ -n "$at" ] || { echo "equiv.sh: $id has no line to mutate" >&2; exit 1; }
dir=$build/mutants/${id}_equiv
rm -rf "$dir"
mkdir -p "$dir/gate"
NEW_TEXT=$new awk -v n="$at" 'FNR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next } { print }' \
  "$file" > "$dir/gate/$(basename "$file")"
if cmp -s "$file" "$dir/gate/$(basename "$file")"; then
  echo "equiv.sh: $id changed nothing" >&2
  exit 1
fi
top=$(awk '/^module / {print $2; exit}' "$file")

# Every RTL file is read; the top takes only what it instantiates
gold_files=$(ls rtl/*.sv | tr '\n' ' ')
gate_files=$(ls rtl/*.sv | sed "s#^$file\$#$dir/gate/$(basename "$file")#" | tr '\n' ' ')

# ----------------------------------------------------------------------------
# Structural equivalence with induction over matched registers
# ----------------------------------------------------------------------------
# The unit is read twice, the gold copy renamed before the mutated one is
# read. Asynchronous resets become synchronous muxes, so that a changed reset
# value is compared too.
cat > "$dir/equiv.ys" << EOF
read_slang --top $top $gold_files
rename $top gold
read_slang --top $top $gate_files
rename $top gate
proc
opt_clean
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
EOF
# The structural passes prove or give up, so a failure decides nothing, and a
# proof that reaches the same limit as the miter proofs fails as well
start=$(date +%s)
if timeout 300 yosys -q -l "$dir/equiv.log" "$dir/equiv.ys" > /dev/null 2>&1; then
  echo "$id equivalent ($top, structural, $(($(date +%s) - start)) s)"
  if [ $record = 1 ]; then
    mkdir -p "$build/mutants"; exec {lock}> "$build/mutants/table.lock"
    flock "$lock"
    tmp=$(mktemp "$table.XXXXXX")
    awk -F'\t' -v OFS='\t' -v id="$id" -v t="equiv:$top" '$1 == id {$8 = t; $9 = "equivalent"} {print}' \
      "$table" > "$tmp" && chmod 644 "$tmp" && mv "$tmp" "$table"
    rm -f "$tmp"
    exec {lock}>&-
  fi
  exit 0
fi
echo "$id undecided: not proved equivalent ($top), see $dir/equiv.log"
exit 2
