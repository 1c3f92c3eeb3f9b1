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
  log=$work/$unit.flow.log
  config=$work/config/$unit

  # EARLIER ATTEMPT
  # The flow skips steps whose results exist, so an earlier attempt of the unit is moved aside whole and kept.
  if [ -e "$work/logs/asap7/$unit" ] || [ -e "$log" ]; then
    attempt=1
    while [ -e "$work/attempts/$unit.$attempt" ]; do attempt=$((attempt + 1)); done
    keep=$work/attempts/$unit.$attempt
    for area in logs reports results objects; do
      if [ -e "$work/$area/asap7/$unit" ]; then
        mkdir -p "$keep/$area/asap7"
        mv "$work/$area/asap7/$unit" "$keep/$area/asap7/"
      fi
    done
    for file in "$unit.flow.log" "$unit.sta.log" "$unit.seconds" "$unit.commit"; do
      [ -e "$work/$file" ] && mv "$work/$file" "$keep/"
    done
    [ -e "$config" ] && mv "$config" "$keep/config"
  fi

  # CONFIG SNAPSHOT
  # The flow's sub-makes read the config again at every step, so each layout runs on its own copy and an
  # edit in syn/ never reaches a layout that is already running.
  mkdir -p "$config"
  cp syn/unit.mk syn/unit.sdc syn/unit_links.txt syn/canonicalize.tcl syn/asap7_macros.sv syn/unit_sta.tcl "$config/"
  for floorplan in syn/"$unit".floorplan.mk syn/"$unit".macros.tcl; do
    [ -f "$floorplan" ] && cp "$floorplan" "$config/"
  done
  [ -f syn/"$unit".macros.tcl ] && cp syn/columns.macros.tcl "$config/"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config/unit.mk" REPO_DIR="$repo" INY_UNIT="$unit"
        WORK_HOME="$work" NUM_CORES="$cores")

  commit=$(git rev-parse --short HEAD)
  [ -z "$(git status --porcelain -- rtl ":(exclude)rtl/chk" syn scripts/pnr.sh)" ] || commit="$commit+"
  echo "$commit" > "$work/$unit.commit"
  start=$SECONDS

  # Units with wide ports need more die edge for their pins than their cells give, so the core margin
  # is sized from the synthesized port count.
  margin=""
  if "${flow[@]}" synth > "$log" 2>&1; then
    margin=$(python3 syn/unit_margin.py "$work/results/asap7/$unit/base/1_2_yosys.v" \
      "$work/reports/asap7/$unit/base/synth_stat.txt" 30)
  fi
  if [ -n "$margin" ] && "${flow[@]}" CORE_MARGIN="$margin" finish >> "$log" 2>&1; then
    "${flow[@]}" CORE_MARGIN="$margin" run RUN_SCRIPT="$config/unit_sta.tcl" RUN_LOG_NAME_STEM=unit_sta \
      > "$work/$unit.sta.log" 2>&1
  else
    echo "pnr: $unit flow failed, see $log"
  fi
  echo $((SECONDS - start)) > "$work/$unit.seconds"
done

python3 syn/pnr_report.py --commit "$(git rev-parse HEAD)" "$work" $units
