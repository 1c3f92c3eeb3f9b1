#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build, design plus bound checkers.
set -u
cd "$(dirname "$0")/.."
passed=0
failed=0
for build in rtl/iny_dcoh.f rtl/iny_dcoh_256k.f; do
  if verilator --lint-only -Wall -f "$build" -f rtl/iny_chk.f --top-module iny_dcoh; then
    echo "PASS lint verilator $build"; passed=$((passed + 1))
  else
    echo "FAIL lint verilator $build"; failed=$((failed + 1))
  fi
  if slang -q -f "$build" -f rtl/iny_chk.f --top iny_dcoh; then
    echo "PASS lint slang $build"; passed=$((passed + 1))
  else
    echo "FAIL lint slang $build"; failed=$((failed + 1))
  fi
done
echo "lint: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
