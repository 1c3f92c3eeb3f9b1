#!/usr/bin/env bash
# The body is one group, read whole before it runs, so that edits of this file do not reach a running copy.
{
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/table.tsv
out=obj/mutants
shared=$out/shared
limit=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-2}
most_waived=2

usage() {
  echo "usage: $0 [--alone] [ID...] | --recheck [ID...] | --base | --compare ID..."
  exit 2
}

# MUTANT_JOBS_FILE, when set, holds the current job count and is read again before each row starts, so that a
# caller running other work beside the rows can hand them more jobs later. MUTANT_JOBS stays the upper bound.
jobs_now() {
  local now=""
  [ -n "${MUTANT_JOBS_FILE:-}" ] && now=$(cat "$MUTANT_JOBS_FILE" 2>/dev/null)
  case $now in
    '' | *[!0-9]*) now=$jobs ;;
  esac
  [ "$now" -gt "$jobs" ] && now=$jobs
  [ "$now" -ge 1 ] || now=1
  echo "$now"
}

# The design is compiled without optimization in a row's own build, because its compile costs far more than
# the slower run. The shared build runs every row and the plain tests, so it keeps -O1. The harness objects,
# compiled once, keep -O1 too.
verilator_opt=${MUTANT_VERILATOR_OPT:--O2}
design_opt=${MUTANT_DESIGN_OPT:--O0}
shared_opt=${MUTANT_SHARED_OPT:--O1}
common_opt=${MUTANT_COMMON_OPT:--O1}

# The design, harness, model and test list come from one tree, the work tree unless MUTANT_SOURCE names
# another (such as an exported commit), so that edits landing during a long run do not mix into it.
tree=$(cd "${MUTANT_SOURCE:-.}" && pwd)
list=$tree/dv/tests/list.txt
known=$tree/dv/tests/known_failures.txt

[ -f "$table" ] || { echo "run.sh: missing $table"; exit 1; }
mkdir -p "$out"

declare -A test_args
while read -r name rest; do
  [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
  test_args[$name]=$rest
done < "$list"

declare -A known_failure
if [ -f "$known" ]; then
  while read -r name rest; do
    [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
    known_failure[$name]=1
  done < "$known"
fi

mode=rows
case ${1:-} in
  --recheck | --base | --compare | --alone)
    mode=${1#--}
    shift
    ;;
  -*) usage ;;
esac
ids=("$@")
[ "$mode" = compare ] && [ ${#ids[@]} -eq 0 ] && usage

# BUILD
# The harness, the model and the Verilator runtime see the design only through Viny_dcoh.h, which a one-line
# mutant does not change. Their objects are compiled once in the shared build and copied into every own build
# whose Viny_dcoh.h matches, and make skips them because the copies are newer than their sources. The selector
# package adds a member to the shared build's Viny_dcoh.h, so an own build never matches it and compiles the
# harness again, at the design's optimization.
verilate() {
  timeout 1800 verilator --cc --exe --top-module iny_dcoh \
    --x-initial unique --x-assign unique --assert "$verilator_opt" -Wno-fatal \
    -f rtl/iny_dcoh.f -f rtl/iny_chk.f --Mdir vsim \
    -CFLAGS "-std=c++17 -I$tree/dv/sim -I$tree/dv/model -I$tree/sw" \
    -o "$(pwd)/iny_sim" \
    "$tree"/dv/sim/*.cpp $(ls "$tree"/dv/model/*.cpp | grep -v selftest)
}

compile() {
  timeout 1800 make -C vsim -f Viny_dcoh.mk -j "$1" OPT_FAST="$2" OPT_SLOW=-O0 OPT_GLOBAL="$2" "${@:3}"
}

harness_objects() {
  (cd vsim && make -f Viny_dcoh.mk -pn 2>/dev/null |
    sed -nE 's/^(VM_USER_CLASSES|VM_GLOBAL_FAST|VM_GLOBAL_SLOW) = (.*)$/\2/p' | tr ' ' '\n' |
    sed -n 's/^\(.\+\)$/\1.o/p' | sort -u)
}

generate() {
  python3 dv/mutants/schemata.py --table "$table" --source "$tree" "$@"
}

# SHARED BUILD
# Every row that can share it is put behind the +mutant selector in one copy of rtl/. A row whose guarded
# line does not verilate is left out by name and the copy is generated again. An error that names no guarded
# line leaves every row to its own build, so that the copy is the plain design.
build_shared() {
  local excludes=() log=$shared/build.log
  local row_id row_mode number file line reason lines added any
  while :; do
    generate --out "$shared" schemata "${excludes[@]}" > "$out/schemata.log" || return 1
    if (cd "$shared" && verilate) > "$log" 2>&1; then
      break
    fi
    lines=$(sed -nE 's/^%Error[^:]*: (rtl\/[^:]+):([0-9]+):.*/\1:\2/p' "$log" | sort -u)
    added=0
    any=0
    while IFS=$'\t' read -r row_id row_mode number file line reason; do
      [ "$row_mode" = shared ] || continue
      any=1
      if grep -qxF "$file:$line" <<< "$lines"; then
        excludes+=(--exclude "$row_id=guarded form does not verilate")
        added=1
      fi
    done < "$shared/rows.tsv"
    [ "$any" -eq 1 ] || return 1
    if [ "$added" -eq 0 ]; then
      grep -m5 '^%Error' "$log"
      echo "run.sh: the shared copy does not verilate at a line of no row, so every row builds alone"
      while IFS=$'\t' read -r row_id row_mode number file line reason; do
        [ "$row_mode" = shared ] && excludes+=(--exclude "$row_id=shared copy does not verilate")
      done < "$shared/rows.tsv"
    fi
  done

  local objects object
  objects=$(cd "$shared" && harness_objects)
  [ -n "$objects" ] || return 1
  # shellcheck disable=SC2086
  (
    cd "$shared" &&
      compile "$(jobs_now)" "$common_opt" $objects &&
      compile "$(jobs_now)" "$shared_opt"
  ) >> "$log" 2>&1 || return 1
  [ -x "$shared/iny_sim" ] || return 1
  rm -rf "$out/common"
  mkdir -p "$out/common"
  cp "$shared/vsim/Viny_dcoh.h" "$out/common/"
  for object in $objects; do
    cp "$shared/vsim/$object" "$out/common/" || return 1
  done
  rm -rf "$shared/vsim"
}

build_alone() {
  local dir=$1
  (
    cd "$dir" &&
      verilate &&
      if [ -f "$root/$out/common/Viny_dcoh.h" ] && cmp -s vsim/Viny_dcoh.h "$root/$out/common/Viny_dcoh.h"; then
        cp "$root/$out"/common/*.o vsim/ && touch vsim/*.o
      else
        echo "run.sh: Viny_dcoh.h differs from the shared build's, compiling the harness too"
      fi &&
      compile 1 "$design_opt"
  ) > "$dir/build.log" 2>&1
  local rc=$?
  rm -rf "$dir/vsim"
  [ "$rc" -eq 0 ] && [ -x "$dir/iny_sim" ]
}

with_plusarg() {
  local args=$1
  case " $args " in
    *" +verilator+rand+reset+2 "*) echo "$args" ;;
    *) echo "$args +verilator+rand+reset+2" ;;
  esac
}

# ONE MUTANT
# Every outcome goes to the row's folder as a status word and a reason, never into the table.
verdict() {
  local dir=$1
  echo "$2" > "$dir/status"
  echo "${3:-}" > "$dir/reason"
}

usable_test() {
  local dir=$1 test=$2
  if [ -z "${test_args[$test]+x}" ]; then
    verdict "$dir" no-test "test $test is not in dv/tests/list.txt"
    return 1
  fi
  if [ -n "${known_failure[$test]+x}" ]; then
    verdict "$dir" no-test "test $test fails on the plain design (dv/tests/known_failures.txt)"
    return 1
  fi
}

# The row's own copy of rtl/ with its one-line change, built on its own.
run_alone() {
  local id=$1 test=$2 dir=$3
  rm -rf "$dir"
  mkdir -p "$dir"
  usable_test "$dir" "$test" || return
  local applied status reason
  applied=$(generate --out "$dir" single "$id")
  IFS=$'\t' read -r status reason <<< "$applied"
  if [ "$status" != applied ]; then
    verdict "$dir" not-applicable "${reason:-the row could not be applied}"
    return
  fi
  diff -ru "$tree/rtl" "$dir/rtl" > "$dir/mutant.diff"

  local start=$SECONDS
  if ! build_alone "$dir"; then
    verdict "$dir" no-build "build failed, see $dir/build.log"
    return
  fi
  echo $((SECONDS - start)) > "$dir/build.time"
  run_test "$dir" "$dir/iny_sim" "$test"
}

# The shared build with the row's selector set.
run_shared() {
  local id=$1 test=$2 dir=$3
  rm -rf "$dir"
  mkdir -p "$dir"
  usable_test "$dir" "$test" || return
  local file line
  file=$(row_field "$id" 4)
  line=$(row_field "$id" 5)
  {
    echo "--- $file:$line"
    sed -n "${line}p" "$tree/$file"
    echo "+++ $shared/$file:$line"
    sed -n "${line}p" "$shared/$file"
  } > "$dir/mutant.diff"
  run_test "$dir" "$shared/iny_sim" "$test" "+mutant=$id"
}

# TEST AND VERDICT
# Killed needs the harness's own verdict: an ERROR line (scoreboard, assertion, cycle watchdog) or FAIL.
# A wall-clock time-out or a crash is no kill. On the shared build the log must also show that the selector
# took the row, or a survivor could be the plain design.
run_test() {
  local dir=$1 bin=$2 test=$3 select=${4:-}
  local args
  args=$(with_plusarg "${test_args[$test]}")
  [ -n "$select" ] && args="$args $select"
  echo "$args" > "$dir/test.args"
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$limit" "$bin" $args > "$dir/test.log" 2>&1
  local rc=$?
  echo "$rc" > "$dir/test.rc"
  echo $((SECONDS - start)) > "$dir/test.time"

  local first
  first=$(grep -m1 -E '^(ERROR|%Error|iny_sim: FAIL)' "$dir/test.log" | cut -c1-200)
  if [ -n "$select" ] && ! grep -qx "mutant: ${select#+mutant=} selected" "$dir/test.log"; then
    verdict "$dir" crash "the shared build did not report the selected row"
  elif [ "$rc" -eq 0 ]; then
    verdict "$dir" survived
  elif [ "$rc" -eq 124 ]; then
    verdict "$dir" timeout "no verdict within ${limit}s of wall clock"
  elif [ "$rc" -lt 128 ] && grep -qE '^ERROR cycle [0-9]+ |^%Error|^iny_sim: FAIL ' "$dir/test.log"; then
    verdict "$dir" killed "$first"
  else
    verdict "$dir" crash "exit status $rc without a verdict of the harness"
  fi
}

# ROWS
rows=()
while IFS= read -r row; do
  rows+=("$row")
done < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 7' "$table")

declare -A row_of
for row in "${rows[@]}"; do
  row_of[${row%%$'\t'*}]=$row
done

# field N of the shared build's line for a row: 2 mode, 3 number, 4 file, 5 line, 6 reason
row_field() {
  awk -F'\t' -v id="$1" -v n="$2" '$1 == id { print $n }' "$shared/rows.tsv"
}

selected=()
if [ ${#ids[@]} -eq 0 ]; then
  selected=("${rows[@]}")
else
  for want in "${ids[@]}"; do
    [ -n "${row_of[$want]+x}" ] || { echo "run.sh: no row $want in $table"; exit 1; }
    selected+=("${row_of[$want]}")
  done
fi
[ ${#selected[@]} -gt 0 ] || { echo "run.sh: no row selected"; exit 1; }

start=$SECONDS
if [ "$mode" != recheck ]; then
  if ! build_shared; then
    echo "run.sh: the shared build failed, see $shared/build.log"
    echo "mutants: 0 passed, ${#selected[@]} failed"
    exit 1
  fi
fi
[ -f "$shared/rows.tsv" ] && [ -x "$shared/iny_sim" ] || {
  echo "run.sh: no shared build in $shared"
  echo "mutants: 0 passed, ${#selected[@]} failed"
  exit 1
}
cat "$out/schemata.log"
echo "mutants: shared build in $((SECONDS - start))s"

# PLAIN DESIGN
# With no selector the shared build must pass the test of every selected row, or its kills mean nothing.
plain=$out/plain
rm -rf "$plain"
mkdir -p "$plain"
plain_tests=$(for row in "${selected[@]}"; do
  IFS=$'\x1f' read -r id file line old new class test waiver origin <<< "${row//$'\t'/$'\x1f'}"
  [ -n "${test_args[$test]+x}" ] && [ -z "${known_failure[$test]+x}" ] && echo "$test"
done | sort -u)
running=0
for test in $plain_tests; do
  while [ "$running" -ge "$(jobs_now)" ]; do
    wait -n
    running=$((running - 1))
  done
  mkdir -p "$plain/$test"
  run_test "$plain/$test" "$shared/iny_sim" "$test" &
  running=$((running + 1))
done
wait
plain_failed=0
for test in $plain_tests; do
  status=$(cat "$plain/$test/status" 2>/dev/null || echo crash)
  if [ "$status" = survived ] && ! grep -q '^mutant: ' "$plain/$test/test.log"; then
    echo "plain PASS $test ($(cat "$plain/$test/test.time")s)"
  else
    echo "plain FAIL $test: $status $(cat "$plain/$test/reason" 2>/dev/null) (log $plain/$test/test.log)"
    plain_failed=$((plain_failed + 1))
  fi
done
if [ "$plain_failed" -ne 0 ]; then
  echo "run.sh: the shared build without a selector fails $plain_failed tests of the rows"
  echo "mutants: 0 passed, ${#selected[@]} failed"
  exit 1
fi
[ "$mode" = base ] && exit 0
echo "mutants: plain tests passed on the shared build at $((SECONDS - start))s"

# Rows with an own build start first, because they take longest.
launch() {
  while [ "$running" -ge "$(jobs_now)" ]; do
    wait -n
    running=$((running - 1))
  done
  "$@" &
  running=$((running + 1))
}

running=0
for pass in alone shared; do
  for row in "${selected[@]}"; do
    IFS=$'\x1f' read -r id file line old new class test waiver origin <<< "${row//$'\t'/$'\x1f'}"
    how=$(row_field "$id" 2)
    case $mode:$how in
      recheck:alone)
        [ "$pass" = alone ] || continue
        if [ -x "$out/$id/iny_sim" ]; then
          launch run_test "$out/$id" "$out/$id/iny_sim" "$test"
        else
          mkdir -p "$out/$id"
          verdict "$out/$id" no-build "no binary to recheck"
        fi
        ;;
      compare:shared)
        [ "$pass" = alone ] && launch run_alone "$id" "$test" "$out/$id/own"
        [ "$pass" = shared ] && launch run_shared "$id" "$test" "$out/$id/shared"
        ;;
      compare:*)
        [ "$pass" = alone ] || continue
        mkdir -p "$out/$id/shared"
        verdict "$out/$id/shared" not-shared "$(row_field "$id" 6)"
        ;;
      alone:* | *:alone)
        [ "$pass" = alone ] && launch run_alone "$id" "$test" "$out/$id"
        ;;
      *:shared)
        [ "$pass" = shared ] && launch run_shared "$id" "$test" "$out/$id"
        ;;
      *)
        [ "$pass" = alone ] || continue
        mkdir -p "$out/$id"
        verdict "$out/$id" not-applicable "$(row_field "$id" 6)"
        ;;
    esac
  done
done
wait

# COMPARISON
# The shared build and the row's own build must agree on the verdict. The designs are the same cycle for
# cycle, so the first error line is expected to match as well, and is printed for both.
if [ "$mode" = compare ]; then
  same=0
  differ=0
  declare -A side_status side_reason side_time
  for row in "${selected[@]}"; do
    IFS=$'\x1f' read -r id file line old new class test waiver origin <<< "${row//$'\t'/$'\x1f'}"
    for side in shared own; do
      side_status[$side]=$(cat "$out/$id/$side/status" 2>/dev/null || echo crash)
      side_reason[$side]=$(cat "$out/$id/$side/reason" 2>/dev/null)
      side_time[$side]=$(cat "$out/$id/$side/test.time" 2>/dev/null || echo "?")
    done
    for side in shared own; do
      printf '%s %s %-6s %s after %ss%s\n' "$id" "$test" "$side" "${side_status[$side]}" "${side_time[$side]}" \
        "${side_reason[$side]:+: ${side_reason[$side]}}"
    done
    if [ "${side_status[shared]}" = "${side_status[own]}" ] &&
        { [ "${side_status[own]}" = killed ] || [ "${side_status[own]}" = survived ]; }; then
      if [ "${side_reason[shared]}" = "${side_reason[own]}" ]; then
        echo "SAME $id: ${side_status[own]}, same first error line"
      else
        echo "SAME $id: ${side_status[own]}, first error lines differ"
      fi
      same=$((same + 1))
    else
      echo "DIFFER $id: shared ${side_status[shared]}, own ${side_status[own]}"
      differ=$((differ + 1))
    fi
  done
  echo "compare: $same same, $differ differ, $((SECONDS - start))s"
  [ "$differ" -eq 0 ]
  exit
fi

# REPORT
# A waived survivor passes. Every other outcome except a kill fails, so that the table gets fixed.
killed=0
survived=0
missing=0
other=0
passed=0
failed=0
waived=0
alone=0
for row in "${selected[@]}"; do
  IFS=$'\x1f' read -r id file line old new class test waiver origin <<< "${row//$'\t'/$'\x1f'}"
  dir=$out/$id
  status=$(cat "$dir/status" 2>/dev/null || echo crash)
  reason=$(cat "$dir/reason" 2>/dev/null)
  [ -n "$waiver" ] && waived=$((waived + 1))
  times=""
  if [ -f "$dir/build.time" ]; then
    times=" build $(cat "$dir/build.time")s"
    alone=$((alone + 1))
  elif [ -f "$dir/test.time" ]; then
    times=" shared build"
  fi
  [ -f "$dir/test.time" ] && times="$times run $(cat "$dir/test.time")s"
  case $status in
    killed)
      killed=$((killed + 1))
      passed=$((passed + 1))
      echo "$id killed by $test ($file,$times): $reason"
      ;;
    survived)
      survived=$((survived + 1))
      if [ -n "$waiver" ]; then
        passed=$((passed + 1))
        echo "$id survived $test ($file,$times), waived: $waiver"
      else
        failed=$((failed + 1))
        echo "$id survived $test ($file,$times)"
      fi
      ;;
    not-applicable)
      missing=$((missing + 1))
      failed=$((failed + 1))
      echo "$id not applicable ($file): $reason"
      ;;
    *)
      other=$((other + 1))
      failed=$((failed + 1))
      echo "$id $status ($file, $test$times): $reason"
      ;;
  esac
done
while IFS=$'\t' read -r id how number file line reason; do
  [ "$how" = alone ] && echo "note: $id builds alone: $reason"
done < "$shared/rows.tsv"
if [ "$waived" -gt "$most_waived" ]; then
  echo "run.sh: $waived rows waived, at most $most_waived allowed"
  failed=$((failed + 1))
fi
echo "mutants: $killed killed, $survived survived, $missing not applicable"
[ "$other" -eq 0 ] || echo "mutants: $other with no verdict (build error, time-out, crash or unusable test)"
echo "mutants: $((SECONDS - start))s for ${#selected[@]} rows ($alone on their own build), up to $jobs at a time"
echo "mutants: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
exit
}
