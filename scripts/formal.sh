#!/usr/bin/env bash
# SymbiYosys proofs on the INY_FORMAL build, four tasks at a time. An undecided, failed or missing proof fails.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
out=obj/formal
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-1800}

# TASKS
# sby file, task, property and unit as printed, longest first
tasks=(
  "iny_replay.sby cover replay_reachable iny_tag_replay"
  "iny_replay.sby replay replay_once iny_tag_replay"
  "iny_wb.sby bogus bogus_exact iny_wb"
  "iny_wb.sby wr_cqid wr_cqid_once iny_wb"
  "iny_snp.sby snoop_bound snoop_rsp_bound iny_snp"
  "iny_snp.sby cover snp_reachable iny_snp"
  "iny_wb.sby cover wb_reachable iny_wb"
  "iny_mshr.sby rd_cqid rd_cqid_once iny_mshr_bank"
  "iny_clflush.sby clf_cqid clf_cqid_once iny_clflush"
  "iny_mshr.sby cover mshr_reachable iny_mshr_bank"
  "iny_clflush.sby cover clflush_reachable iny_clflush"
)

missing=0
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL formal: $tool not found"
    missing=$((missing + 1))
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "formal: 0 passed, ${#tasks[@]} failed"
  exit 1
fi

mkdir -p "$out"

run_task() {
  local file=$1 task=$2
  local dir=$out/${file%.sby}_$task
  timeout "$limit" sby -f -d "$dir" "formal/$file" "$task" >"$dir.log" 2>&1
}
export -f run_task
export out limit

# RUN
printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"'

# REPORT
# The engine and the depth are read back from each task's log, so the line shows what actually ran.
passed=0
failed=0
for entry in "${tasks[@]}"; do
  read -r file task property unit <<<"$entry"
  dir=$out/${file%.sby}_$task
  log=$dir/logfile.txt
  status=UNDECIDED
  engine="?"
  depth="?"
  if [ -f "$log" ]; then
    if grep -q "DONE (PASS" "$log"; then
      status=PASS
    elif grep -q "DONE (FAIL" "$log"; then
      status=FAIL
    fi
    start=$(grep -m1 "engine_0: starting process" "$log")
    if grep -q "yosys-abc" <<<"$start" && grep -q "pdr" <<<"$start"; then
      engine="abc pdr"
      depth=unbounded
    elif grep -q "yosys-smtbmc" <<<"$start"; then
      engine="smtbmc $(sed -n 's/.*yosys-smtbmc -s \([a-z]*\).*/\1/p' <<<"$start")"
      depth="depth $(sed -n 's/.* -t \([0-9]*\) .*/\1/p' <<<"$start")"
      grep -q -- " -c " <<<"$start" && depth="cover $depth"
    fi
  fi
  if [ "$status" = PASS ]; then
    echo "PASS $property ($unit, $engine, $depth)"
    passed=$((passed + 1))
  else
    echo "FAIL $property ($unit, $engine, $depth): $status, see $dir"
    grep -h "Assert failed\|Unreached cover\|ERROR" "$log" "$dir.log" 2>/dev/null | head -5
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
