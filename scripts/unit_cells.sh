#!/usr/bin/env bash
# Cells per unit: each unit module is synthesized alone with generic Yosys synthesis and the ASAP7
# macro views, and the cell count of every unit is printed.
set -euo pipefail
cd "$(dirname "$0")/.."
repo=${1:-$(pwd)}
repo=$(cd "$repo" && pwd)
out=${INY_UNIT_CELLS_DIR:-$(pwd)/obj/unit_cells}
jobs=${INY_UNIT_CELLS_JOBS:-3}
units=${INY_UNITS:-"iny_axi_in iny_h2d_in iny_tag iny_data iny_data_bank iny_mshr iny_mshr_bank iny_snp iny_wb iny_ord iny_d2h_arb iny_maint"}
macros=$(pwd)/syn/asap7_macros.sv
export TMPDIR=${TMPDIR:-/tmp}

command -v yosys >/dev/null || { echo "unit_cells: yosys not found"; exit 1; }
[ -f "$repo/rtl/iny_dcoh.f" ] || { echo "unit_cells: no rtl/iny_dcoh.f under $repo"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.log "$out"/*.stat

# SYNTHESIS PER UNIT
run_unit() {
  local unit=$1
  local log=$out/$unit.log
  if (cd "$repo" && timeout 1800 yosys -q -l "$log" -p "read_slang -DINY_ASAP7 --ignore-assertions \
      --allow-toplevel-iface-ports $macros -f rtl/iny_dcoh.f --top $unit; \
      synth -flatten -top $unit; tee -o $out/$unit.stat stat") >/dev/null 2>&1; then
    echo "done $unit"
  else
    echo "FAIL $unit (see $log)"
  fi
}
export -f run_unit
export repo out macros
printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c 'run_unit {}'

# CELL COUNTS
status=0
printf '%-16s %10s %8s\n' unit cells macros
for unit in $units; do
  stat=$out/$unit.stat
  cells=$( [ -f "$stat" ] && awk '/^ +[0-9]+ +[0-9.]* *cells$/ {print $1; exit} /Number of cells:/ {print $NF; exit}' "$stat" || true)
  macros_used=$( [ -f "$stat" ] && awk '$NF ~ /^fake/ {sum += $1} END {print sum + 0}' "$stat" || true)
  if [ -z "$cells" ]; then
    echo "unit_cells: no cell count for $unit"
    status=1
    continue
  fi
  printf '%-16s %10s %8s\n' "$unit" "$cells" "$macros_used"
done
exit $status
