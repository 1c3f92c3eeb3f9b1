#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/table.tsv
out=obj/mutants
limit=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-1}

# The design, harness, model and test list come from one tree, the work tree unless MUTANT_SOURCE names
# another (such as an exported commit), so that edits landing during a long run do not mix into it.
tree=$(cd "${MUTANT_SOURCE:-.}" && pwd)
list=$tree/dv/tests/list.txt

[ -f "$table" ] || { echo "run.sh: missing $table"; exit 1; }
mkdir -p "$out"

declare -A test_args
while read -r name rest; do
  [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
  test_args[$name]=$rest
done < "$list"

# STATUS IN THE TABLE
# Rows are rewritten under a lock so that parallel runs keep each other's results.
set_status() {
  local id=$1
  local status=$2
  (
    flock 9
    awk -F'\t' -v OFS='\t' -v id="$id" -v status="$status" \
      '$1 == id { $8 = status } { print }' "$table" > "$table.tmp" && mv "$table.tmp" "$table"
  ) 9> "$out/.table.lock"
}

# BUILD
build() {
  local dir=$1
  (
    cd "$dir" &&
      timeout 1800 verilator --cc --exe --build -j 2 --top-module iny_dcoh \
        --x-initial unique --x-assign unique --assert -O2 -Wno-fatal \
        -f rtl/iny_dcoh.f -f rtl/iny_chk.f --Mdir vsim \
        -CFLAGS "-std=c++17 -I$tree/dv/sim -I$tree/dv/model -I$tree/sw" \
        -o "$root/$dir/iny_sim" \
        "$tree"/dv/sim/*.cpp $(ls "$tree"/dv/model/*.cpp | grep -v selftest)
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
run_one() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$tree/rtl" "$dir/rtl"

  # apply to the copy, refusing an old text that is not found exactly once
  local found
  found=$(OLD="$old" NEW="$new" perl -0777 -i -pe '
    my $count = () = /\Q$ENV{OLD}\E/g;
    if ($count == 1) { s/\Q$ENV{OLD}\E/$ENV{NEW}/; }
    END { print STDERR "$count\n"; }' "$dir/$file" 2>&1 >/dev/null)
  if [ ! -f "$dir/$file" ] || [ "$found" = "0" ]; then
    echo "line-gone" > "$dir/status"
    return
  fi
  if [ "$found" != "1" ]; then
    echo "no-build" > "$dir/status"
    echo "old text found $found times in $file" > "$dir/build.log"
    return
  fi
  diff -u "$tree/$file" "$dir/$file" > "$dir/mutant.diff"

  # build against the copy, with the harness and the model of the source tree
  if ! build "$dir"; then
    echo "no-build" > "$dir/status"
    return
  fi

  run_test "$id" "$test"
}

# TEST AND VERDICT
# Killed needs the harness's own verdict: an ERROR line (scoreboard, assertion, cycle watchdog) or FAIL.
# A wall-clock time-out or a crash is no kill.
run_test() {
  local id=$1 test=$2
  local dir=$out/$id
  local args
  args=$(with_plusarg "${test_args[$test]:-$test}")
  echo "$args" > "$dir/test.args"
  # shellcheck disable=SC2086
  timeout "$limit" "$dir/iny_sim" $args > "$dir/test.log" 2>&1
  local rc=$?
  echo "$rc" > "$dir/test.rc"

  if [ "$rc" -eq 0 ]; then
    echo "survived" > "$dir/status"
  elif [ "$rc" -eq 124 ]; then
    echo "timeout" > "$dir/status"
  elif [ "$rc" -lt 128 ] && grep -qE '^ERROR cycle [0-9]+ |^%Error|^iny_sim: FAIL ' "$dir/test.log"; then
    echo "killed" > "$dir/status"
  else
    echo "crash" > "$dir/status"
  fi
}

run_row() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  if [ "$recheck" -eq 1 ]; then
    [ -x "$out/$id/iny_sim" ] || { echo "$id: no binary to recheck"; return; }
    run_test "$id" "$test"
  else
    run_one "$id" "$file" "$old" "$new" "$test"
  fi
  local status
  status=$(cat "$out/$id/status")
  set_status "$id" "$status"
  local why=""
  [ -f "$out/$id/test.log" ] && why=$(grep -m1 -E '^(ERROR|%Error|iny_sim: FAIL)' "$out/$id/test.log")
  echo "$id $status${why:+: $why}"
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

running=0
for row in "${selected[@]}"; do
  IFS=$'\t' read -r id file line old new class test status origin <<< "$row"
  run_row "$id" "$file" "$old" "$new" "$test" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# TALLY
killed=0
survived=0
other=0
for row in "${selected[@]}"; do
  id=${row%%$'\t'*}
  case $(cat "$out/$id/status" 2>/dev/null) in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $other other"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
