#!/usr/bin/env bash
# Builds and runs the Murphi models with rumur. Exits non-zero on any violation,
# deadlock, build failure or time-out, or if a model with one fix turned off
# fails to find its counterexample.
set -u

cd "$(dirname "$0")/.."
out=obj/rumur
limit=300
mkdir -p "$out"

if ! command -v rumur >/dev/null 2>&1; then
  echo "rumur not found, installing it with apt-get"
  if ! { apt-get update && apt-get install -y rumur; } >"$out/apt.log" 2>&1; then
    echo "FAIL: cannot install rumur (apt-get needs root and the Debian archive), see $out/apt.log"
    exit 1
  fi
fi

status=0

# build NAME SOURCE: generate and compile the checker
build() {
  local name=$1 source=$2
  if ! rumur --threads 2 "$source" -o "$out/$name.c" >"$out/$name.build.log" 2>&1 ||
     ! cc -O2 -mcx16 "$out/$name.c" -o "$out/$name" -lpthread >>"$out/$name.build.log" 2>&1; then
    echo "FAIL: $name does not build, see $out/$name.build.log"
    return 1
  fi
}

# check NAME SOURCE EXPECT: EXPECT is clean or violation
check() {
  local name=$1 source=$2 expect=$3 rc start elapsed states found
  build "$name" "$source" || { status=1; return; }
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  elapsed=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $name timed out after ${limit} s"
    status=1
    return
  fi
  found=$(grep -A2 -E 'error trace for the error|liveness property .* violated' "$out/$name.log" |
          grep -v -E 'error trace for|^--$|^$' | head -1 | sed 's/^[[:space:]]*//')
  if [ "$expect" = clean ]; then
    if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
      echo "$name: ${states:-?} explored in ${elapsed} s, no error"
    else
      echo "FAIL: $name: ${found:-checker exit $rc}, see $out/$name.log"
      status=1
    fi
  else
    if [ "$rc" -ne 0 ] && [ -n "$found" ]; then
      echo "$name: counterexample as expected (${found}), ${states:-?} explored in ${elapsed} s"
    else
      echo "FAIL: $name should find a counterexample but did not (exit $rc)"
      status=1
    fi
  fi
}

# SHIPPED MODELS
check iny_dcoh model/iny_dcoh.m clean
check iny_tag_pipe model/iny_tag_pipe.m clean

# The liveness pass does not finish on three lines, so it runs on two, where no line is ever evicted.
sed 's/^  LIVE: false;/  LIVE: true;/; s/^  Line: scalarset(3);/  Line: scalarset(2);/' model/iny_tag_pipe.m \
  >"$out/iny_tag_pipe_live.m"
if ! grep -q '^  LIVE: true;' "$out/iny_tag_pipe_live.m" || ! grep -q '^  Line: scalarset(2);' "$out/iny_tag_pipe_live.m"; then
  echo "FAIL: LIVE or Line not found in model/iny_tag_pipe.m"
  status=1
else
  check iny_tag_pipe_live "$out/iny_tag_pipe_live.m" clean
fi

# ONE FIX OFF AT A TIME
sed 's/^  PORT_RULE: true;/  PORT_RULE: false;/' model/iny_dcoh.m >"$out/iny_dcoh_no_port_rule.m"
check iny_dcoh_no_port_rule "$out/iny_dcoh_no_port_rule.m" violation
for fix in FIX_R1 FIX_R2 FIX_R3 FIX_R4 FIX_R4_CYCLE FIX_R14 FIX_R15; do
  sed "s/^  $fix: true;/  $fix: false;/" model/iny_tag_pipe.m >"$out/iny_tag_pipe_no_$fix.m"
  if cmp -s model/iny_tag_pipe.m "$out/iny_tag_pipe_no_$fix.m"; then
    echo "FAIL: constant $fix not found in model/iny_tag_pipe.m"
    status=1
    continue
  fi
  check "iny_tag_pipe_no_$fix" "$out/iny_tag_pipe_no_$fix.m" violation
done

exit $status
