#!/usr/bin/env bash
# ============================================================================
# run_jobs.sh : run shell commands side by side as make jobs
# ============================================================================
# Usage: run_jobs.sh JOBS < COMMANDS
# Each line of standard input is one command. Under a parallel make the
# commands take their slots from its job server, so that every list run by
# the CI line shares the machine's cores, and JOBS is not used. Otherwise
# JOBS commands run at a time. The exit code is 0 when every command ended 0.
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
