#!/usr/bin/env bash
# ============================================================================
# equiv_rtl.sh : eqcheck of a unit's netlist against released RTL
# ============================================================================
# Usage: tools/equiv_rtl.sh UNIT COMMIT [BUILD]
# With BLOCK=voter in the make call, UNIT is a unit of the sensor voter.
# EQUIV_RESET names an active-low reset from which both runs start.
set -uo pipefail
export LC_ALL=C
cd "$(dirname "$0")/.."
root=$(pwd)

unit=${1:?unit, for example signature}
commit=${2:?released commit}
build=${3:-build}
top=bya_$unit
wall=${EQUIV_WALL_S:-900}
threads=${EQUIV_THREADS:-2}
reset=${EQUIV_RESET:-}

# Settings of the Makefile and its includes
value() {
  make --no-print-directory -s BUILD="$build" --eval='print-%: ; @echo $($*)' "print-$1"
}
libs=$(value SYNTH_LIBS)
macro_libs=$(value SYNTH_MACRO_LIBS)
synth_tool=$(value SYNTH_TOOL)
equiv_tool=$(value EQUIV_RUN)
rtl_list=$(value RTL_F)
[ -n "$rtl_list" ] || { echo "equiv_rtl: no RTL file list"; exit 1; }

# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so the inputs lie in in/ below a real folder
dir=$(realpath -m "$build/equiv_rtl/$unit")
rm -rf "$dir" && mkdir -p "$dir/in" "$dir/released"

# ----------------------------------------------------------------------------
# Netlist of the present RTL, with its stages
# ----------------------------------------------------------------------------
make --no-print-directory BUILD="$build" synth SYNTH_TOP="$top" SYNTH_DIR="$dir/syn" \
  SYNTH_FOCUS= SYNTH_STAGES="$dir/in/st" > "$dir/synth.txt" 2>&1 ||
  { tail -20 "$dir/synth.txt"; echo "equiv_rtl: $top: synthesis failed"; exit 1; }
cp "$dir/syn/$top.v" "$dir/in/net.v"

# ----------------------------------------------------------------------------
# Reference of the released RTL
# ----------------------------------------------------------------------------
git -C "$root" archive "$commit" rtl | tar -x -C "$dir/released" ||
  { echo "equiv_rtl: commit $commit not found"; exit 1; }
[ -f "$dir/released/$rtl_list" ] || { echo "equiv_rtl: $rtl_list not in commit $commit"; exit 1; }
sources=$(grep -v -E '^[[:space:]]*(#|//|-|$)' "$dir/released/$rtl_list" | sed "s|^|$dir/released/|")
# shellcheck disable=SC2086
$synth_tool ref --top "$top" $(for f in $libs $macro_libs; do printf -- '--lib %s ' "$f"; done) \
  -o "$dir/in/ref.v" --findings "$dir/findings.txt" $sources > "$dir/ref.log" 2>&1 ||
  { tail -20 "$dir/ref.log"; echo "equiv_rtl: $top: reference not written"; exit 1; }

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " $libs $macro_libs | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  if [ -n "$reset" ]; then
    echo "reset: {$reset: 0}"
    echo "reset_cycles: 1"
  fi
  echo "hints: ['in/st']"
  echo "budget_wall_s: $wall"
  echo "threads: $threads"
} > "$dir/job.yaml"
start=$(date +%s)
(cd "$dir" && $equiv_tool --config job.yaml > eqcheck.log 2>&1)
rc=$?
verdict=$(grep -m1 -o 'Verdict: .*' "$dir/eqcheck.log" | cut -c1-100)
echo "equiv_rtl: $top against $commit: exit $rc, ${verdict:-no verdict}, $(($(date +%s) - start)) s"
exit $rc
