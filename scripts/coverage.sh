#!/usr/bin/env bash
# Line, branch and cover-point coverage of the design over the tests of make test.
set -u
cd "$(dirname "$0")/.."

out=obj/vcov
runs=$out/runs
bin=obj/iny_sim_cov
tag_obj=obj/unit_tag_cov
target=${COVERAGE_TARGET:-90}

fail_all() {
  echo "coverage: $1"
  echo "FAIL lines: $1"
  echo "FAIL branches: $1"
  echo "FAIL cover points: $1"
  echo "coverage: 0 passed, 3 failed"
  exit 1
}

for tool in verilator verilator_coverage python3 make; do
  command -v "$tool" > /dev/null || fail_all "$tool not found"
done

# JOBS
# One run of the harness takes about 0.5 GB, so the job count is bounded by free memory as well as cores.
cores=$(nproc)
free_mb=$(awk '/MemAvailable/ {print int($2 / 1024)}' /proc/meminfo)
jobs=${COVERAGE_JOBS:-$(( cores < free_mb / 600 ? cores : free_mb / 600 ))}
[ "$jobs" -ge 1 ] || jobs=1
echo "coverage: $jobs jobs"

# BUILD AND RUN
# The tag unit testbench builds and runs in the background, beside the harness build and the top-level list.
# With TEST_COVERAGE=1 make test has already run both suites on the instrumented builds, and its counts and
# logs in obj/vcov are taken instead. They must be newer than both binaries.
if [ "${TEST_COVERAGE:-0}" = 1 ]; then
  for file in "$out/top.log" "$out/tag_unit.log" obj/iny_sim "$tag_obj/Vtb_iny_tag"; do
    [ -f "$file" ] || fail_all "TEST_COVERAGE=1 but $file is missing, run make test with TEST_COVERAGE=1 first"
  done
  grep -q -- '--coverage-line --coverage-user' obj/vsim/options.txt 2>/dev/null \
    || fail_all "obj/iny_sim was not built with coverage, run make test with TEST_COVERAGE=1 first"
  for log in "$out/top.log" "$out/tag_unit.log"; do
    for binary in obj/iny_sim "$tag_obj/Vtb_iny_tag"; do
      [ "$log" -nt "$binary" ] || fail_all "$log is older than $binary, run make test with TEST_COVERAGE=1 again"
    done
  done
  echo "coverage: counts of the runs of make test"
  tally_rc() {
    local tally
    tally=$(sed -nE 's/^([0-9]+) passed, ([0-9]+) failed$/\2/p' "$1" | tail -n 1)
    [ -n "$tally" ] && [ "$tally" -eq 0 ]
  }
  tally_rc "$out/top.log"
  top_rc=$?
  tally_rc "$out/tag_unit.log"
  tag_rc=$?
else
  rm -rf "$runs" "$out/logs"
  mkdir -p "$runs"
  start=$SECONDS
  TAG_UNIT_OBJ=$tag_obj TAG_UNIT_VFLAGS="--coverage-line --coverage-user" TAG_UNIT_COV_DIR=$runs \
    dv/unit/tag/run.sh > "$out/tag_unit.log" 2>&1 &
  tag_pid=$!

  if ! make --no-print-directory "$bin" DV_COV_JOBS="$jobs" > obj/cov_build.log 2>&1; then
    tail -n 20 obj/cov_build.log
    wait "$tag_pid"
    fail_all "harness build failed, see obj/cov_build.log"
  fi
  echo "coverage: harness build $((SECONDS - start))s"

  start=$SECONDS
  INY_COV_DIR=$runs DV_TEST_TIMEOUT=${DV_TEST_TIMEOUT:-900} DV_SIM_BIN=$bin DV_TEST_JOBS=$jobs \
    DV_TEST_LOGS=$out/logs bash dv/run_tests.sh > "$out/top.log" 2>&1
  top_rc=$?
  echo "coverage: top-level runs $((SECONDS - start))s with $jobs jobs"
  wait "$tag_pid"
  tag_rc=$?
  echo "coverage: tag unit build and runs ended $((SECONDS - start))s after the top-level runs began"
fi

problem=""
if [ "$top_rc" -ne 0 ]; then
  grep -E '^(FAIL|KNOWN-FAIL)' "$out/top.log"
  problem="top-level tests failed, see $out/top.log"
fi
if [ "$tag_rc" -ne 0 ]; then
  grep -E '^(FAIL|KNOWN-FAIL)' "$out/tag_unit.log"
  problem="${problem:+$problem; }tag unit tests failed, see $out/tag_unit.log"
fi
grep -hE '^[0-9]+ passed, [0-9]+ failed$' "$out/top.log" "$out/tag_unit.log" | sed 's/^/coverage: runs /'

# Every run must leave its database, or its counts would be silently missing.
expected=$(( $(grep -cvE '^[[:space:]]*(#|$)' dv/tests/list.txt) + $(grep -cE '^  "[a-z0-9_]+ [0-9]+"$' dv/unit/tag/run.sh) ))
found=$(find "$runs" -name '*.dat' | wc -l)
if [ "$found" -ne "$expected" ]; then
  problem="${problem:+$problem; }$found coverage files for $expected runs"
fi
[ -z "$problem" ] || fail_all "$problem"

# MERGE AND REPORT
if ! verilator_coverage --write "$out/merged.dat" "$runs"/*.dat > "$out/merge.log" 2>&1; then
  fail_all "verilator_coverage merge failed, see $out/merge.log"
fi
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" > /dev/null 2>&1 \
  || echo "coverage: no lcov file written (not needed for the figures)"

python3 dv/coverage/report.py --database "$out/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --plan doc/test_plan.rst --holes "$out/holes.txt" --target "$target" | tee "$out/report.log"
rc=${PIPESTATUS[0]}
tally=$(sed -nE 's/^report: ([0-9]+ passed, [0-9]+ failed)$/\1/p' "$out/report.log")
[ -n "$tally" ] || fail_all "report printed no verdict (exit $rc)"
echo "coverage: $tally"
[ "$rc" -eq 0 ]
