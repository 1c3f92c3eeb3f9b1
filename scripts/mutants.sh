#!/usr/bin/env bash
# Builds every row of the mutant table on its own copy of rtl/ and runs the row's test against it.
set -u
cd "$(dirname "$0")/.."

missing=0
for tool in verilator make g++ perl awk diff timeout; do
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
