#!/usr/bin/env bash
# Builds the tag-pipeline unit testbench and runs every test with its fixed seed.
set -u
cd "$(dirname "$0")/../../.."

obj=${TAG_UNIT_OBJ:-obj/unit_tag}
bin=$obj/Vtb_iny_tag
limit=${TAG_TEST_TIMEOUT:-900}

tests=(
  "r1_replay_full 11"
  "r2_retire_window_read_s1 21"
  "r2_retire_window_read_s2 22"
  "r2_retire_window_read_s3 23"
  "r2_retire_window_snoop_s1 31"
  "r2_retire_window_snoop_s2 32"
  "r2_retire_window_snoop_s3 33"
  "set_hazard_one_set 41"
  "r14_snoop_behind_install 42"
  "r14_read_behind_install 43"
  "r15_own_write_victim 44"
  "r14_read_behind_replay 45"
  "r15_snoop_own_write 46"
  "r15_read_around_snoop 47"
  "r15_snoop_around_snoop 48"
  "snoop_rows 51"
  "hit_under_miss 61"
  "parked_chain_order 71"
  "sweep_lost_lines 81"
  "alloc_hold_read 91"
  "alloc_hold_upgrade 92"
  "alloc_four_banks 101"
  "weak_caps 102"
  "r31_weak_stream 103"
  "r29_flush_held 104"
  "r30_idle_timeout 105"
  "snoop_tag_half 106"
  "ctrl_flips 107"
  "s3_follow_miss 111"
  "s3_follow_miss_dirty 117"
  "s3_follow_own 112"
  "s3_follow_strong 115"
  "s3_follow_strong_clean 119"
  "s3_follow_install 113"
  "s3_follow_install_clean 118"
  "s3_follow_snoop 114"
  "s3_follow_snoop_clean 116"
)

passed=0
failed=0
known_failed=0
mkdir -p "$obj"

# KNOWN FAILURES
# A listed test that fails is reported with its reason and does not fail the suite.
declare -A known
if [ -f dv/unit/tag/known_failures.txt ]; then
  while read -r name rest; do
    [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
    known[$name]=$rest
  done < dv/unit/tag/known_failures.txt
fi

# SOURCES
# The tag package goes first because the checker imports it.
srcs=(rtl/iny_pkg.sv rtl/if/*.sv rtl/mem/*.sv rtl/lib/*.sv)
[ -f rtl/core/iny_tag_pkg.sv ] && srcs+=(rtl/core/iny_tag_pkg.sv)
for f in rtl/core/iny_tag*.sv; do
  [ -f "$f" ] && [ "$f" != rtl/core/iny_tag_pkg.sv ] && srcs+=("$f")
done
for f in rtl/chk/iny_tag_chk.sv rtl/chk/iny_tag_flags_chk.sv rtl/chk/iny_tag_outcome_chk.sv rtl/chk/iny_fifo_chk.sv; do
  [ -f "$f" ] && srcs+=("$f")
done
srcs+=(dv/unit/tag/tb_iny_tag.sv)

# BUILD
# The test program's initial blocks become one coroutine of some 180,000 lines, which takes g++ far longer
# at -Os than the whole design does. Files that hold nothing but initial coroutines are compiled at -O0, and
# without the precompiled header, which is built for -Os and would be refused. Files that also hold the
# design's evaluation keep -Os.
build_jobs=${TAG_UNIT_JOBS:-$(scripts/jobs.sh 600)}
initial_opt=${TAG_UNIT_INITIAL_OPT:--O0}

build() {
  # TAG_UNIT_VFLAGS adds build options (the coverage build), TAG_UNIT_COV_DIR collects each run's counts.
  # shellcheck disable=SC2086
  verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Wno-fatal -j "$build_jobs" \
    ${TAG_UNIT_VFLAGS:-} --top-module tb_iny_tag -Idv/unit/tag -Mdir "$obj" -o Vtb_iny_tag "${srcs[@]}" || return 1
  local file
  : > "$obj/initial_opt.mk"
  for file in $(cd "$obj" && awk '
      FNR == 1 { if (all > 0 && all == initial) print name; name = FILENAME; all = 0; initial = 0 }
      /^[A-Za-z].*\) \{$/ { all++ }
      /^VlCoroutine Vtb_iny_tag___024root___eval_initial__.*\) \{$/ { initial++ }
      END { if (all > 0 && all == initial) print name }' Vtb_iny_tag___024root__*.cpp); do
    {
      echo "${file%.cpp}.o: OPT_FAST := $initial_opt"
      echo "${file%.cpp}.o: VK_PCH_I_FAST := -include Vtb_iny_tag__pch.h"
    } >> "$obj/initial_opt.mk"
  done
  echo "run.sh: compiled at $initial_opt: $(sed -n 's/\.o: OPT_FAST.*//p' "$obj/initial_opt.mk" | tr '\n' ' ')"
  make -C "$obj" -f Vtb_iny_tag.mk -f initial_opt.mk -j "$build_jobs" Vtb_iny_tag
}

build_error=""
if ! command -v verilator > /dev/null; then
  build_error="verilator not found"
elif [ ! -f rtl/core/iny_tag.sv ]; then
  build_error="rtl/core/iny_tag.sv missing"
elif ! build > "$obj/build.log" 2>&1; then
  build_error="build failed, see $obj/build.log"
elif [ ! -x "$bin" ]; then
  build_error="no binary after the build"
fi

# RUN
# The tests are independent, so they run several at a time, and the verdicts are read in list order.
jobs=${TAG_TEST_JOBS:-$(scripts/jobs.sh 200)}

run_test() {
  local name=$1 seed=$2
  local cov_arg=()
  [ -n "${TAG_UNIT_COV_DIR:-}" ] && cov_arg=(+verilator+coverage+file+"$TAG_UNIT_COV_DIR/tag_$name.dat")
  timeout "$limit" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$name" +seed="$seed" \
    "${cov_arg[@]}" > "$obj/$name.log" 2>&1
  echo $? > "$obj/$name.rc"
}

if [ -z "$build_error" ]; then
  running=0
  for entry in "${tests[@]}"; do
    read -r name seed <<< "$entry"
    rm -f "$obj/$name.rc"
    run_test "$name" "$seed" &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
fi

for entry in "${tests[@]}"; do
  read -r name seed <<< "$entry"
  if [ -n "$build_error" ]; then
    echo "FAIL $name: $build_error"
    failed=$((failed + 1))
    continue
  fi

  log=$obj/$name.log
  rc=$(cat "$obj/$name.rc" 2>/dev/null || echo "no exit status")
  verdict=$(grep -E "^(PASS|FAIL) $name" "$log" | tail -n 1)
  if [ "$rc" = 0 ] && [ "$verdict" = "PASS $name" ]; then
    if [ -n "${known[$name]+x}" ]; then
      echo "PASS $name (listed in dv/unit/tag/known_failures.txt, remove it there)"
    else
      echo "PASS $name"
    fi
    passed=$((passed + 1))
    continue
  fi
  if [ -n "$verdict" ] && [ "${verdict:0:4}" = "FAIL" ]; then
    reason=${verdict#"FAIL $name: "}
  elif [ "$rc" = 124 ]; then
    reason="timed out after ${limit}s"
  else
    reason=$(grep -m 1 -E "%Error|Assertion failed" "$log")
    [ -z "$reason" ] && reason="exit code $rc without a verdict"
  fi
  # A crash, time-out or missing verdict is a failure even for a listed test.
  if [ -n "${known[$name]+x}" ] && [ "${verdict:0:4}" = "FAIL" ]; then
    echo "KNOWN-FAIL $name: ${known[$name]}"
    echo "    $reason"
    known_failed=$((known_failed + 1))
    continue
  fi
  echo "FAIL $name: $reason"
  failed=$((failed + 1))
done

echo "tag unit: $known_failed known failures"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
