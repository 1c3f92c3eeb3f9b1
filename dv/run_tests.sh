#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."

bin=${DV_SIM_BIN:-obj/iny_sim}
list=dv/tests/list.txt
known=dv/tests/known_failures.txt
limit=${DV_TEST_TIMEOUT:-300}
jobs=${DV_TEST_JOBS:-$(scripts/jobs.sh 200)}
logs=${DV_TEST_LOGS:-obj/vsim/logs}
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.rc "$logs"/*.time

declare -A reason
if [ -f "$known" ]; then
  while read -r name rest; do
    [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
    reason[$name]=$rest
  done < "$known"
fi

names=()
declare -A args
while read -r name rest; do
  [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
  names+=("$name")
  args[$name]=$rest
done < "$list"

run_one() {
  local name=$1
  local log="$logs/$name.log"
  if [ ! -x "$bin" ]; then
    echo "missing binary $bin" > "$log"
    echo 127 > "$logs/$name.rc"
    return
  fi
  local start=$SECONDS
  # shellcheck disable=SC2086
  INY_COV_NAME=$name timeout "$limit" "$bin" ${args[$name]} > "$log" 2>&1
  echo $? > "$logs/$name.rc"
  echo $((SECONDS - start)) > "$logs/$name.time"
}

report() {
  local name=$1
  local rc
  rc=$(cat "$logs/$name.rc")
  local took
  took=$(cat "$logs/$name.time" 2>/dev/null || echo "?")
  local why=""
  case $rc in
    0) ;;
    124) why="timed out after ${limit}s" ;;
    127) why="missing binary $bin" ;;
    1) why=$(grep -m1 -E '^(ERROR|%Error|scoreboard: cycle)' "$logs/$name.log" || true) ;;
    *) why="exit status $rc" ;;
  esac
  [ "$rc" -ne 0 ] && [ -z "$why" ] && why="exit status $rc"
  local summary
  summary=$(grep -E '^(bandwidth|mix:|snoop latency|hit burst)' "$logs/$name.log" | sed 's/^/    /')
  if [ "$rc" -eq 0 ]; then
    if [ -n "${reason[$name]+x}" ]; then
      echo "PASS $name (${took}s, listed in $known, remove it there)"
    else
      echo "PASS $name (${took}s)"
    fi
    passed=$((passed + 1))
  elif [ "$rc" -eq 1 ] && [ -n "${reason[$name]+x}" ]; then
    # only a run that ended on its own checks can be a known failure, never a crash, time-out or missing binary
    echo "KNOWN-FAIL $name (${took}s): ${reason[$name]}"
    echo "    $why"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name (${took}s): $why (log $logs/$name.log)"
    failed=$((failed + 1))
  fi
  [ -n "$summary" ] && echo "$summary"
}

# ORDER
# The tests that run for minutes start first, so that none of them is left running alone at the end. The
# verdicts are still printed in list order.
first=(illegal_storm_1 weak_cap_wake_1 evict_snoop_race_11 snoop_rsp_count_1 stream_rd_bw)
order=()
declare -A queued
for name in "${first[@]}" "${names[@]}"; do
  [ -n "${args[$name]+x}" ] && [ -z "${queued[$name]+x}" ] || continue
  order+=("$name")
  queued[$name]=1
done

passed=0
failed=0
known_failed=0
running=0
for name in "${order[@]}"; do
  run_one "$name" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

for name in "${names[@]}"; do
  report "$name"
done
for name in "${!reason[@]}"; do
  [ -n "${args[$name]+x}" ] || echo "note: $name in $known is not in $list"
done

echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
