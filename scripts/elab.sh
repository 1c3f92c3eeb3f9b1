#!/usr/bin/env bash
# Yosys reads each shipped build with the ASAP7 macro views and rejects latches, loops, undriven and multiply
# driven nets.
set -u
cd "$(dirname "$0")/.."
mkdir -p obj/elab
export TMPDIR=/tmp
passed=0
failed=0
for build in rtl/iny_dcoh.f rtl/iny_dcoh_256k.f; do
  name=$(basename "$build" .f)
  log=obj/elab/$name.log
  if yosys -q -l "$log" -p "read_slang -DINY_ASAP7 syn/asap7_macros.sv -f $build --top iny_dcoh; \
      hierarchy -top iny_dcoh; proc; flatten; opt_clean; \
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; \
      check -assert" >/dev/null 2>&1; then
    echo "PASS elab $build"; passed=$((passed + 1))
  else
    echo "FAIL elab $build (see $log)"; grep -E "ERROR|Warning" "$log" | head -20; failed=$((failed + 1))
  fi
done
echo "elab: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
