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
  local name=$1 source=$2 expect=$3 rc start elapsed states rules found
  build "$name" "$source" || { status=1; return; }
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  elapsed=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  rules=$(grep -Eo '[0-9]+ rules fired' "$out/$name.log" | tail -1)
  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $name timed out after ${limit} s"
    status=1
    return
  fi
  found=$(grep -A2 -E 'error trace for the error|liveness property .* violated' "$out/$name.log" |
          grep -v -E 'error trace for|^--$|^$' | head -1 | sed 's/^[[:space:]]*//')
  if [ "$expect" = clean ]; then
    if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
      echo "$name: ${states:-?}, ${rules:-? rules fired} in ${elapsed} s, no error"
    else
      echo "FAIL: $name: ${found:-checker exit $rc}, see $out/$name.log"
      status=1
    fi
  else
    if [ "$rc" -ne 0 ] && [ -n "$found" ]; then
      echo "$name: counterexample as expected (${found}), ${states:-?}, ${rules:-? rules fired} in ${elapsed} s"
    else
      echo "FAIL: $name should find a counterexample but did not (exit $rc)"
      status=1
    fi
  fi
}

# pipe_copy NAME CONST=VALUE...: the pipeline model with constants changed
pipe_copy() {
  local name=$1 pair const value
  shift
  cp model/iny_tag_pipe.m "$out/$name.m"
  for pair in "$@"; do
    const=${pair%%=*}
    value=${pair#*=}
    if ! grep -q "^  $const: " "$out/$name.m"; then
      echo "FAIL: constant $const not found in model/iny_tag_pipe.m"
      return 1
    fi
    sed -i "s/^  $const: [^;]*;/  $const: $value;/" "$out/$name.m"
  done
}

# SHIPPED MODELS
check iny_dcoh model/iny_dcoh.m clean
check iny_tag_pipe model/iny_tag_pipe.m clean

# The liveness pass does not finish on three lines, so it runs on two, where no line is ever evicted.
if pipe_copy iny_tag_pipe_live LIVE=true 'Line=scalarset(2)'; then
  check iny_tag_pipe_live "$out/iny_tag_pipe_live.m" clean
else
  status=1
fi

# ONE FIX OFF AT A TIME
sed 's/^  PORT_RULE: true;/  PORT_RULE: false;/' model/iny_dcoh.m >"$out/iny_dcoh_no_port_rule.m"
check iny_dcoh_no_port_rule "$out/iny_dcoh_no_port_rule.m" violation

# These copies run without the exactness check of the S3 flags, so each must find a fault the design shows.
for fix in FIX_R1 FIX_R2 FIX_R3 FIX_R4 FIX_R4_CYCLE FIX_R14 FIX_R15 FIX_S2_ISSUE; do
  if pipe_copy "iny_tag_pipe_no_$fix" "$fix=false" EXACT=false; then
    check "iny_tag_pipe_no_$fix" "$out/iny_tag_pipe_no_$fix.m" violation
  else
    status=1
  fi
done

# A second snoop of the line must be in S2 while the first takes the data, which needs two snoop trackers.
if pipe_copy iny_tag_pipe_no_FIX_S2_LEFT FIX_S2_LEFT=false EXACT=false NSNP=2; then
  check iny_tag_pipe_no_FIX_S2_LEFT "$out/iny_tag_pipe_no_FIX_S2_LEFT.m" violation
else
  status=1
fi

# The host never sends a GO for the line of an outstanding snoop, so only the exactness check sees this one.
if pipe_copy iny_tag_pipe_no_FIX_S2_GO FIX_S2_GO=false; then
  check iny_tag_pipe_no_FIX_S2_GO "$out/iny_tag_pipe_no_FIX_S2_GO.m" violation
else
  status=1
fi

exit $status
