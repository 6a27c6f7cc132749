#!/usr/bin/env bash
# ============================================================================
# run_jobs.sh : run shell commands side by side as make jobs
# ============================================================================
# Usage: run_jobs.sh JOBS < COMMANDS
# Under a parallel make the commands take their slots from its job server
# and JOBS is not used, so that every list of the CI line shares the cores.
set -u

jobs=$1
jobfile=$(mktemp "${TMPDIR:-/tmp}/run_jobs.XXXXXX")
trap 'rm -f "$jobfile"' EXIT

# One target a command
number=0
{
  echo "SHELL := /bin/bash"
  while IFS= read -r command; do
    [ -n "$command" ] || continue
    number=$((number + 1))
    printf 'all: job%d\njob%d:\n\t@%s\n' "$number" "$number" "${command//\$/\$\$}"
  done
  echo "all:"
} > "$jobfile"

# Slots of the make above, or JOBS of its own
slots=(-j "$jobs")
if [[ " ${MAKEFLAGS:-} " == *" --jobserver-auth="* ]]; then
  slots=()
fi
make -s -k --no-print-directory -f "$jobfile" "${slots[@]}" all
