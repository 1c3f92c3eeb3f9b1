#!/usr/bin/env bash
# Generates plain Verilog models of the ASAP7 cells a netlist uses from the functions in the PDK's Liberty files.
set -euo pipefail
[ $# -eq 2 ] || { echo "usage: $0 NETLIST OUT_DIR" >&2; exit 1; }
netlist=$1
out=$2

command -v yosys >/dev/null || { echo "gls_cells: yosys not found" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "gls_cells: FLOW_HOME not set to the OpenROAD flow" >&2; exit 1; }
[ -s "$netlist" ] || { echo "gls_cells: no netlist at $netlist" >&2; exit 1; }
mkdir -p "$out"

# CELLS OF THE NETLIST
grep -oE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' "$netlist" | awk '{ print $1 }' | sort -u > "$out/cells.txt"
[ -s "$out/cells.txt" ] || { echo "gls_cells: no ASAP7 cells in $netlist" >&2; exit 1; }

# LIBERTY FUNCTIONS
# The slow-corner RVT files are the ones synthesis maps to. The function is the same at every corner.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  lib=$lib_dir/asap7sc7p5t_$group
  [ -f "$lib" ] || { echo "gls_cells: missing $lib" >&2; exit 1; }
  libs+=("$lib")
done

# Cells without a function (the clock gates among them) are read as empty boxes and never reach the
# netlist. The model check catches any used cell whose output is left undriven.
models=$out/asap7_cells.v
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -p "
  read_liberty -ignore_miss_func ${libs[*]}
  proc
  opt -purge
  select -none
  select -add $(tr '\n' ' ' < "$out/cells.txt")
  write_verilog -noattr -selected $models.new
" >/dev/null || { echo "gls_cells: yosys failed, see $out/yosys.log" >&2; exit 1; }

written=$(grep -c '^module ' "$models.new" || true)
used=$(wc -l < "$out/cells.txt")
if [ "$written" -ne "$used" ]; then
  grep -oE '^module [A-Za-z0-9_]+' "$models.new" | awk '{ print $2 }' | sort | comm -13 - "$out/cells.txt" |
    sed 's/^/gls_cells: no Liberty cell /' >&2
  echo "gls_cells: $written models for $used used cells" >&2
  exit 1
fi
cmp -s "$models.new" "$models" && rm "$models.new" || mv "$models.new" "$models"
echo "gls_cells: $used cell models written to $models" >&2
