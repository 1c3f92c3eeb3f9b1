#!/usr/bin/env bash
# Builds the rows of the mutant table into one copy of rtl/ behind a run-time selector, runs the row's test on
# it with the row selected, and builds alone each row whose line cannot be guarded that way.
set -u
cd "$(dirname "$0")/.."

missing=0
for tool in verilator make g++ python3 awk diff timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL mutants: tool missing: $tool"
    missing=$((missing + 1))
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "mutants: 0 passed, $missing failed"
  exit 1
fi

MUTANT_JOBS=${MUTANT_JOBS:-$(scripts/jobs.sh 1500)} dv/mutants/run.sh "$@"
