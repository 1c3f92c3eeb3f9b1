#!/usr/bin/env bash
# Runs every test suite of make test and prints the combined tally.
set -u
cd "$(dirname "$0")/.."
mkdir -p obj/test
passed=0
failed=0

# With TEST_COVERAGE=1 the suites run on the coverage-instrumented builds and leave their counts, logs and
# tallies in obj/vcov for make coverage. The instrumented runs are slower, so they get the coverage time limit.
cov=obj/vcov
tag_env=()
top_env=()
if [ "${TEST_COVERAGE:-0}" = 1 ]; then
  rm -rf "$cov/runs" "$cov/logs" "$cov/top.log" "$cov/tag_unit.log"
  mkdir -p "$cov/runs"
  tag_env=(TAG_UNIT_OBJ=obj/unit_tag_cov "TAG_UNIT_VFLAGS=--coverage-line --coverage-user" TAG_UNIT_COV_DIR="$cov/runs")
  top_env=(INY_COV_DIR="$cov/runs" DV_TEST_LOGS="$cov/logs" DV_TEST_TIMEOUT="${DV_TEST_TIMEOUT:-900}")
fi

# CPU-SECONDS
# Each suite runs in a subshell that writes its children's user and system times when it ends, so that the
# suite in the background is not counted in the one in the foreground.
cpu_of() {
  awk 'END { split($1, user, "m"); split($2, sys, "m");
    printf "%d\n", user[1] * 60 + user[2] + sys[1] * 60 + sys[2] }' "$1"
}

tally_of() {
  local name=$1 log=$2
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

run_suite() {
  local name=$1
  shift
  local start=$SECONDS
  (
    "$@" 2>&1 | tee "obj/test/$name.log"
    times > "obj/test/$name.times"
  )
  echo "test: $name suite took $((SECONDS - start))s and $(cpu_of "obj/test/$name.times") CPU-seconds"
  tally_of "$name" "obj/test/$name.log"
}

# TAG UNIT BESIDE THE TOP LEVEL
# The tag testbench build is mostly one large file, so it runs in the background while the top-level list
# takes the other cores. Its log is printed when both are done.
tag_start=$SECONDS
(
  env "${tag_env[@]}" dv/unit/tag/run.sh > obj/test/tag_unit.log 2>&1
  times > obj/test/tag_unit.times
) &
tag_pid=$!

run_suite model make --no-print-directory model-selftest
run_suite top env "${top_env[@]}" bash dv/run_tests.sh

wait "$tag_pid"
cat obj/test/tag_unit.log
echo "test: tag unit build and runs ended $((SECONDS - tag_start))s after they began and took" \
  "$(cpu_of obj/test/tag_unit.times) CPU-seconds"
tally_of tag_unit obj/test/tag_unit.log

if [ "${TEST_COVERAGE:-0}" = 1 ]; then
  cp obj/test/top.log "$cov/top.log"
  cp obj/test/tag_unit.log "$cov/tag_unit.log"
fi

echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
