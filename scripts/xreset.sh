#!/usr/bin/env bash
# make xreset: the synthesized 256 KiB netlist started from X in Icarus, checked for known outputs out of reset.
set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

work=obj/gls
compile_limit=${INY_XRESET_COMPILE_TIMEOUT:-3600}
run_limit=${INY_XRESET_TIMEOUT:-7200}
mkdir -p "$work"

for tool in iverilog vvp timeout /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "xreset: $tool not found"; exit 1; }
done
netlist=$(scripts/gls_netlist.sh) || { echo "xreset: no netlist"; exit 1; }

# CELL AND MACRO MODELS
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
shopt -s nullglob
cell_models=("$cells"/*RVT*.v)
[ "${#cell_models[@]}" -gt 0 ] || { echo "xreset: no RVT cell models in $cells"; exit 1; }
[ -f "$cells/empty.v" ] || { echo "xreset: missing $cells/empty.v"; exit 1; }
macro_models=("$repo/dv/gls/iny_gls_sram.sv")
for macro in fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram_256x128 fakeregfile_64x64; do
  [ -f "dv/gls/$macro.sv" ] || { echo "xreset: missing model dv/gls/$macro.sv"; exit 1; }
  macro_models+=("$repo/dv/gls/$macro.sv")
done

# COMPILE
# Icarus reports the cells' conditional edge paths as unsupported. Those are timing only, and the
# simulation runs without delays.
start=$SECONDS
rm -f "$work/xreset.vvp"
rc=0
/usr/bin/time -f "%e s %M KiB" -o "$work/xreset_compile.time" \
  timeout "$compile_limit" iverilog -g2012 -s iny_xreset_tb -o "$work/xreset.vvp" \
  "${cell_models[@]}" "$cells/empty.v" "${macro_models[@]}" dv/gls/iny_xreset_tb.sv "$netlist" \
  > "$work/xreset_compile.log" 2>&1 || rc=$?
if [ "$rc" -ne 0 ] || [ ! -s "$work/xreset.vvp" ]; then
  grep -v 'sorry: ifnone with an edge-sensitive path' "$work/xreset_compile.log" | head -20
  [ "$rc" -eq 124 ] && echo "xreset: compile timed out after ${compile_limit} s"
  echo "xreset: compile failed (exit status $rc), see $work/xreset_compile.log"
  exit 1
fi
echo "xreset: compiled in $((SECONDS - start)) s ($(cat "$work/xreset_compile.time"))"
grep -v 'sorry: ifnone with an edge-sensitive path' "$work/xreset_compile.log" | head -10 || true

# RUN
log=$work/xreset.log
rc=0
/usr/bin/time -f "%e s %M KiB" -o "$work/xreset.time" timeout "$run_limit" vvp -n "$work/xreset.vvp" > "$log" 2>&1 || rc=$?
grep '^xreset: ' "$log" || true
[ "$rc" -eq 124 ] && echo "xreset: simulation timed out after ${run_limit} s"
if [ "$rc" -eq 0 ] && grep -q '^xreset: PASS$' "$log" && ! grep -q 'FAIL' "$log"; then
  echo "PASS xreset ($(cat "$work/xreset.time"))"
  exit 0
fi
echo "FAIL xreset (exit status $rc, log $log)"
exit 1
