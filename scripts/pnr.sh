#!/usr/bin/env bash
# make pnr: ASAP7 layout of each unit of the 256 KiB build with the OpenROAD flow, then the per-unit table.
set -uo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

for tool in yosys openroad klayout python3; do
  command -v "$tool" >/dev/null || { echo "pnr: $tool not found"; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: FLOW_HOME not set to the OpenROAD flow"; exit 1; }

# One instance of each replicated unit, smallest first by ASAP7 cells (scripts/unit_cells.sh --mapped).
# iny_wb and iny_axi_in are only wiring. The modules of each together are past what one unit layout holds, so each
# module is laid out alone.
default_units="iny_d2h_arb iny_wb_alloc iny_axi_in_lanes iny_wb_retire iny_axi_in_wr iny_maint iny_h2d_in iny_ord \
iny_wb_issue iny_wb_cam iny_wb_entry iny_mshr_bank iny_snp iny_tag_bank iny_data_bank iny_axi_in_rd iny_wb_lines"
units=${INY_PNR_UNITS:-$default_units}
work=${INY_PNR_WORK:-$repo/obj/pnr}
cores=${INY_PNR_CORES:-$(nproc)}
mkdir -p "$work"

for unit in $units; do
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/unit.mk" INY_UNIT="$unit" WORK_HOME="$work"
        NUM_CORES="$cores")
  log=$work/$unit.flow.log
  start=$SECONDS

  # Units with wide ports need more die edge for their pins than their cells give, so the core margin
  # is sized from the synthesized port count.
  margin=""
  if "${flow[@]}" synth > "$log" 2>&1; then
    margin=$(python3 syn/unit_margin.py "$work/results/asap7/$unit/base/1_2_yosys.v" \
      "$work/reports/asap7/$unit/base/synth_stat.txt" 30)
  fi
  if [ -n "$margin" ] && "${flow[@]}" CORE_MARGIN="$margin" finish >> "$log" 2>&1; then
    "${flow[@]}" CORE_MARGIN="$margin" run RUN_SCRIPT="$repo/syn/unit_sta.tcl" RUN_LOG_NAME_STEM=unit_sta \
      > "$work/$unit.sta.log" 2>&1
  else
    echo "pnr: $unit flow failed, see $log"
  fi
  echo $((SECONDS - start)) > "$work/$unit.seconds"
done

python3 syn/pnr_report.py "$work" $units
