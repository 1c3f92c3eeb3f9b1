#!/usr/bin/env bash
# Synthesizes the 256 KiB build with the OpenROAD flow for the netlist checks and prints the netlist path.
set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

for tool in yosys make; do
  command -v "$tool" >/dev/null || { echo "gls_netlist: $tool not found" >&2; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "gls_netlist: FLOW_HOME not set to the OpenROAD flow" >&2; exit 1; }

work=${INY_GLS_SYNTH_WORK:-$repo/obj/gls_synth}
cores=${NUM_CORES:-$(nproc)}
mkdir -p "$work"

# The flow rebuilds the netlist only when its sources or the config changed.
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config_256k.mk" WORK_HOME="$work" NUM_CORES="$cores" \
    synth > "$work/flow.log" 2>&1; then
  tail -20 "$work/flow.log" >&2
  echo "gls_netlist: synthesis failed, see $work/flow.log" >&2
  exit 1
fi

netlist=$work/results/asap7/iny_dcoh_256k/base/1_2_yosys.v
[ -s "$netlist" ] || { echo "gls_netlist: no netlist at $netlist" >&2; exit 1; }
grep -q '^module iny_dcoh(' "$netlist" || { echo "gls_netlist: $netlist has no module iny_dcoh" >&2; exit 1; }
echo "$netlist"
