#!/usr/bin/env bash
# Runs every test suite of make test and prints the combined tally.
set -u
cd "$(dirname "$0")/.."
mkdir -p obj/test
passed=0
failed=0

run_suite() {
  local name=$1
  shift
  local log=obj/test/$name.log
  "$@" 2>&1 | tee "$log"
  local tally
  tally=$(sed -nE 's/^(model: )?([0-9]+) passed, ([0-9]+) failed$/\2 \3/p' "$log" | tail -n 1)
  if [ -z "$tally" ]; then
    echo "FAIL $name: no tally printed"
    failed=$((failed + 1))
    return
  fi
  read -r p f <<<"$tally"
  passed=$((passed + p))
  failed=$((failed + f))
}

run_suite model make --no-print-directory model-selftest
run_suite tag_unit dv/unit/tag/run.sh
run_suite top bash dv/run_tests.sh

echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
