#!/usr/bin/env bash
# Synthesizes the 256 KiB build with the OpenROAD flow for the netlist checks and prints the netlist path.
set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

for tool in yosys make git /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "gls_netlist: $tool not found" >&2; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "gls_netlist: FLOW_HOME not set to the OpenROAD flow" >&2; exit 1; }

work=${INY_GLS_SYNTH_WORK:-$repo/obj/gls_synth}
cores=${NUM_CORES:-$(nproc)}
mkdir -p "$work"
results=$work/results/asap7/iny_dcoh_256k/base
reports=$work/reports/asap7/iny_dcoh_256k/base
netlist=$results/1_2_yosys.v
source_file=$work/netlist_source.txt

# YOSYS NETLIST
# The goal is the yosys netlist itself, because the flow's synth target goes on to build an
# OpenROAD database that the checks never read. The flow rebuilds the netlist only when the RTL,
# the libraries or the SDC changed.
before=$(stat -c %Y "$netlist" 2>/dev/null || echo none)
if ! /usr/bin/time -f "%e s %M KiB" -o "$work/synth.time.new" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config_256k.mk" WORK_HOME="$work" NUM_CORES="$cores" \
    "$netlist" > "$work/flow.log" 2>&1; then
  tail -20 "$work/flow.log" >&2
  echo "gls_netlist: synthesis failed, see $work/flow.log" >&2
  exit 1
fi
[ -s "$netlist" ] || { echo "gls_netlist: no netlist at $netlist" >&2; exit 1; }
grep -q '^module iny_dcoh(' "$netlist" || { echo "gls_netlist: $netlist has no module iny_dcoh" >&2; exit 1; }

# SOURCE RECORD
# The commit is taken when the netlist is rewritten, and files changed since that commit are named with it.
if [ "$(stat -c %Y "$netlist")" != "$before" ] || [ ! -s "$source_file" ]; then
  mv "$work/synth.time.new" "$work/synth.time"
  {
    git rev-parse HEAD
    git status --porcelain -- rtl syn | sed 's/^/changed /'
  } > "$source_file"
else
  rm -f "$work/synth.time.new"
fi
cells=$(awk '/Number of cells:/ { print $NF; exit } /^ +[0-9]+ +[-0-9.eE+]* *cells$/ { print $1; exit }' "$reports/synth_stat.txt" 2>/dev/null || true)
echo "gls_netlist: RTL commit $(head -1 "$source_file"), ${cells:-unknown} cells, synthesis $(cat "$work/synth.time" 2>/dev/null || echo 'time unknown')" >&2
echo "$netlist"
