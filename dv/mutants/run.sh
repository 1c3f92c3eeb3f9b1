#!/usr/bin/env bash
# The body is one group, read whole before it runs, so that edits of this file do not reach a running copy.
{
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/table.tsv
out=obj/mutants
limit=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-2}
most_waived=2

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

# The design is compiled without optimization in the mutant builds, because its compile costs far more than
# the slower run. The harness objects, compiled once, keep -O1.
verilator_opt=${MUTANT_VERILATOR_OPT:--O2}
design_opt=${MUTANT_DESIGN_OPT:--O0}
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

# BUILD
# The harness, the model and the Verilator runtime see the design only through Viny_dcoh.h, which a one-line
# mutant does not change. Their objects are compiled once and copied into every build whose Viny_dcoh.h
# matches, and make skips them because the copies are newer than their sources.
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

build_common() {
  local dir=$out/common
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$tree/rtl" "$dir/rtl"
  (
    cd "$dir" &&
      verilate &&
      objects=$(cd vsim && make -f Viny_dcoh.mk -pn 2>/dev/null |
        sed -nE 's/^(VM_USER_CLASSES|VM_GLOBAL_FAST|VM_GLOBAL_SLOW) = (.*)$/\2/p' | tr ' ' '\n' |
        sed -n 's/^\(.\+\)$/\1.o/p' | sort -u) &&
      [ -n "$objects" ] &&
      # shellcheck disable=SC2086
      compile "$(jobs_now)" "$common_opt" $objects
  ) > "$dir/build.log" 2>&1 || return 1
  cp "$dir"/vsim/*.o "$dir/vsim/Viny_dcoh.h" "$dir/"
  rm -rf "$dir/vsim" "$dir/rtl"
}

build() {
  local dir=$1
  (
    cd "$dir" &&
      verilate &&
      if [ -f "$root/$out/common/Viny_dcoh.h" ] && cmp -s vsim/Viny_dcoh.h "$root/$out/common/Viny_dcoh.h"; then
        cp "$root/$out"/common/*.o vsim/ && touch vsim/*.o
      else
        echo "run.sh: Viny_dcoh.h differs from the plain build's, compiling the harness too"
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

# UNMUTATED COPY
# Every test named in the table must pass on the plain copy, or its kills mean nothing.
if [ "${1:-}" = "--base" ]; then
  dir=$out/base
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$tree/rtl" "$dir/rtl"
  build "$dir" || { echo "run.sh: the unmutated copy does not build, see $dir/build.log"; exit 1; }
  failed=0
  while IFS= read -r test; do
    log=$dir/$(echo "$test" | tr -c 'A-Za-z0-9_\n' '_').log
    # shellcheck disable=SC2086
    timeout "$limit" "$dir/iny_sim" $(with_plusarg "${test_args[$test]:-$test}") > "$log" 2>&1
    rc=$?
    if [ "$rc" -eq 0 ]; then
      echo "base PASS $test"
    else
      echo "base FAIL $test (exit $rc, log $log)"
      failed=$((failed + 1))
    fi
  done < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 7 { print $7 }' "$table" | sort -u)
  [ "$failed" -eq 0 ]
  exit
fi

# ONE MUTANT
# Every outcome goes to the row's folder as a status word and a reason, never into the table.
verdict() {
  local dir=$1
  echo "$2" > "$dir/status"
  echo "${3:-}" > "$dir/reason"
}

run_one() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"

  if [ -z "${test_args[$test]+x}" ]; then
    verdict "$dir" no-test "test $test is not in dv/tests/list.txt"
    return
  fi
  if [ -n "${known_failure[$test]+x}" ]; then
    verdict "$dir" no-test "test $test fails on the plain design (dv/tests/known_failures.txt)"
    return
  fi
  if [ ! -f "$tree/$file" ]; then
    verdict "$dir" not-applicable "$file no longer exists"
    return
  fi
  cp -r "$tree/rtl" "$dir/rtl"

  # apply to the copy, refusing an old text that is not found exactly once
  local found
  found=$(OLD="$old" NEW="$new" perl -0777 -i -pe '
    my $count = () = /\Q$ENV{OLD}\E/g;
    if ($count == 1) { s/\Q$ENV{OLD}\E/$ENV{NEW}/; }
    END { print STDERR "$count\n"; }' "$dir/$file" 2>&1 >/dev/null)
  if [ "$found" = "0" ]; then
    verdict "$dir" not-applicable "old text no longer found in $file"
    return
  fi
  if [ "$found" != "1" ]; then
    verdict "$dir" not-applicable "old text found $found times in $file"
    return
  fi
  diff -u "$tree/$file" "$dir/$file" > "$dir/mutant.diff"

  # build against the copy, with the harness and the model of the source tree
  local start=$SECONDS
  if ! build "$dir"; then
    verdict "$dir" no-build "build failed, see $dir/build.log"
    return
  fi
  echo $((SECONDS - start)) > "$dir/build.time"

  run_test "$id" "$test"
}

# TEST AND VERDICT
# Killed needs the harness's own verdict: an ERROR line (scoreboard, assertion, cycle watchdog) or FAIL.
# A wall-clock time-out or a crash is no kill.
run_test() {
  local id=$1 test=$2
  local dir=$out/$id
  local args
  args=$(with_plusarg "${test_args[$test]}")
  echo "$args" > "$dir/test.args"
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$limit" "$dir/iny_sim" $args > "$dir/test.log" 2>&1
  local rc=$?
  echo "$rc" > "$dir/test.rc"
  echo $((SECONDS - start)) > "$dir/test.time"

  local first
  first=$(grep -m1 -E '^(ERROR|%Error|iny_sim: FAIL)' "$dir/test.log" | cut -c1-200)
  if [ "$rc" -eq 0 ]; then
    verdict "$dir" survived
  elif [ "$rc" -eq 124 ]; then
    verdict "$dir" timeout "no verdict within ${limit}s of wall clock"
  elif [ "$rc" -lt 128 ] && grep -qE '^ERROR cycle [0-9]+ |^%Error|^iny_sim: FAIL ' "$dir/test.log"; then
    verdict "$dir" killed "$first"
  else
    verdict "$dir" crash "exit status $rc without a verdict of the harness"
  fi
}

run_row() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  if [ "$recheck" -eq 1 ]; then
    if [ -x "$out/$id/iny_sim" ]; then
      run_test "$id" "$test"
    else
      verdict "$out/$id" no-build "no binary to recheck"
    fi
  else
    run_one "$id" "$file" "$old" "$new" "$test"
  fi
}

# ROWS
# With --recheck the kept binaries are run again without a rebuild, for a changed test or verdict rule.
recheck=0
if [ "${1:-}" = "--recheck" ]; then
  recheck=1
  shift
fi
ids=("$@")
rows=()
while IFS= read -r row; do
  rows+=("$row")
done < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 7' "$table")

selected=()
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  if [ ${#ids[@]} -eq 0 ]; then
    selected+=("$row")
  else
    for want in "${ids[@]}"; do
      [ "$want" = "$id" ] && selected+=("$row")
    done
  fi
done
[ ${#selected[@]} -gt 0 ] || { echo "run.sh: no row selected"; exit 1; }

start=$SECONDS
if [ "$recheck" -eq 0 ] && ! build_common; then
  echo "run.sh: the harness objects do not build, see $out/common/build.log"
  echo "mutants: 0 passed, ${#selected[@]} failed"
  exit 1
fi
echo "mutants: harness objects compiled in $((SECONDS - start))s"

running=0
for row in "${selected[@]}"; do
  # split on a unit separator, because bash merges runs of tabs and would lose an empty waiver
  IFS=$'\x1f' read -r id file line old new class test waiver origin <<< "${row//$'\t'/$'\x1f'}"
  while [ "$running" -ge "$(jobs_now)" ]; do
    wait -n
    running=$((running - 1))
  done
  run_row "$id" "$file" "$old" "$new" "$test" &
  running=$((running + 1))
done
wait

# REPORT
# A waived survivor passes. Every other outcome except a kill fails, so that the table gets fixed.
killed=0
survived=0
missing=0
other=0
passed=0
failed=0
waived=0
for row in "${selected[@]}"; do
  IFS=$'\x1f' read -r id file line old new class test waiver origin <<< "${row//$'\t'/$'\x1f'}"
  dir=$out/$id
  status=$(cat "$dir/status" 2>/dev/null || echo crash)
  reason=$(cat "$dir/reason" 2>/dev/null)
  [ -n "$waiver" ] && waived=$((waived + 1))
  times=""
  [ -f "$dir/build.time" ] && times=" build $(cat "$dir/build.time")s"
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
if [ "$waived" -gt "$most_waived" ]; then
  echo "run.sh: $waived rows waived, at most $most_waived allowed"
  failed=$((failed + 1))
fi
echo "mutants: $killed killed, $survived survived, $missing not applicable"
[ "$other" -eq 0 ] || echo "mutants: $other with no verdict (build error, time-out, crash or unusable test)"
echo "mutants: $((SECONDS - start))s for ${#selected[@]} rows, up to $jobs at a time"
echo "mutants: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
exit
}
