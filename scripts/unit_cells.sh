#!/usr/bin/env bash
# Cells per unit: each unit module is synthesized alone and the cell count of every unit is printed.
# With --mapped the units of scripts/pnr.sh are mapped to the ASAP7 slow-corner cells with the layout defines,
# and units past MAX_CELLS are flagged and fail the run.
set -euo pipefail
cd "$(dirname "$0")/.."
mode=generic
if [ "${1:-}" = "--mapped" ]; then
  mode=mapped
  shift
fi
repo=${1:-$(pwd)}
repo=$(cd "$repo" && pwd)
out=${INY_UNIT_CELLS_DIR:-$(pwd)/obj/unit_cells}
jobs=${INY_UNIT_CELLS_JOBS:-3}
macros=$(pwd)/syn/asap7_macros.sv
max_cells=${INY_UNIT_MAX_CELLS:-50000}
export TMPDIR=${TMPDIR:-/tmp}

command -v yosys >/dev/null || { echo "unit_cells: yosys not found"; exit 1; }
[ -f "$repo/rtl/iny_dcoh.f" ] || { echo "unit_cells: no rtl/iny_dcoh.f under $repo"; exit 1; }

if [ "$mode" = mapped ]; then
  out=$out/mapped
  pnr_units=$(sed -n '/^default_units="/,/"$/p' scripts/pnr.sh | tr -d '\\\n' | sed -n 's/^default_units="\(.*\)"$/\1/p')
  [ -n "$pnr_units" ] || { echo "unit_cells: no default_units line in scripts/pnr.sh"; exit 1; }
  units=${INY_UNITS:-$pnr_units}
else
  units=${INY_UNITS:-"iny_axi_in iny_h2d_in iny_tag iny_data iny_data_bank iny_mshr iny_mshr_bank iny_snp iny_wb iny_ord iny_d2h_arb iny_maint"}
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.log "$out"/*.stat

# ASAP7 LIBRARIES
# The RVT slow-corner libraries of the layout's WC corner, unpacked once because ABC reads plain text.
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
seq_lib=""
comb_libs=""
if [ "$mode" = mapped ]; then
  [ -n "${FLOW_HOME:-}" ] || { echo "unit_cells: FLOW_HOME not set to the OpenROAD flow"; exit 1; }
  lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
  mkdir -p "$out/lib"
  for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
    SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
    src=$lib_dir/asap7sc7p5t_$group
    [ -f "$src" ] || { echo "unit_cells: missing $src"; exit 1; }
    lib=$out/lib/$(basename "$src" .gz)
    case $src in
      *.gz) gzip -dc "$src" > "$lib" ;;
      *) cp "$src" "$lib" ;;
    esac
    case $group in
      SEQ_*) seq_lib=$lib ;;
    esac
    comb_libs="$comb_libs -liberty $lib"
  done
fi

# SYNTHESIS PER UNIT
run_unit() {
  local unit=$1
  local log=$out/$unit.log
  local script
  if [ "$mode" = mapped ]; then
    script="read_slang -DINY_ASAP7 -DINY_CACHE_256K --ignore-assertions --allow-toplevel-iface-ports $macros \
      -f rtl/iny_dcoh.f --top $unit; synth -flatten -top $unit; dfflibmap -liberty $seq_lib $dont_use; \
      abc $comb_libs $dont_use; opt_clean; tee -o $out/$unit.stat stat"
  else
    script="read_slang -DINY_ASAP7 --ignore-assertions --allow-toplevel-iface-ports $macros -f rtl/iny_dcoh.f \
      --top $unit; synth -flatten -top $unit; tee -o $out/$unit.stat stat"
  fi
  if (cd "$repo" && timeout 3600 yosys -q -l "$log" -p "$script") >/dev/null 2>&1; then
    echo "done $unit"
  else
    echo "FAIL $unit (see $log)"
  fi
}
export -f run_unit
export repo out macros mode seq_lib comb_libs dont_use
printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c 'run_unit {}'

# CELL COUNTS
# Macros are the black-box RAM views and are not counted as cells.
status=0
if [ "$mode" = mapped ]; then
  printf '%-16s %10s %8s %8s\n' unit cells flops macros
else
  printf '%-16s %10s %8s\n' unit cells macros
fi
for unit in $units; do
  stat=$out/$unit.stat
  cells=$( [ -f "$stat" ] && awk '/^ +[0-9]+ +[0-9.]* *cells$/ {print $1; exit} /Number of cells:/ {print $NF; exit}' "$stat" || true)
  macros_used=$( [ -f "$stat" ] && awk '$NF ~ /^fake/ {sum += $1} END {print sum + 0}' "$stat" || true)
  if [ -z "$cells" ]; then
    echo "unit_cells: no cell count for $unit"
    status=1
    continue
  fi
  if [ "$mode" = generic ]; then
    printf '%-16s %10s %8s\n' "$unit" "$cells" "$macros_used"
    continue
  fi
  flops=$(awk '$NF ~ /^(DFF|ASYNC_DFF|DHL|DLL)[A-Za-z0-9]*_ASAP7/ {sum += $1} END {print sum + 0}' "$stat")
  unmapped=$(awk '$NF ~ /^\$_/ {sum += $1} END {print sum + 0}' "$stat")
  cells=$((cells - macros_used))
  note=""
  if [ "$unmapped" -ne 0 ]; then
    note="  $unmapped generic cells left unmapped"
    status=1
  fi
  if [ "$cells" -gt "$max_cells" ]; then
    note="$note  over $max_cells"
    status=1
  fi
  printf '%-16s %10s %8s %8s%s\n' "$unit" "$cells" "$flops" "$macros_used" "$note"
done
exit $status
