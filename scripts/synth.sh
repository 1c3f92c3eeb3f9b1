#!/usr/bin/env bash
# make synth: ASAP7 synthesis of the full build with the OpenROAD flow, then OpenSTA at the slow corner.
set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

for tool in yosys sta openroad; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found"; exit 1; }
done
[ -x /usr/bin/time ] || { echo "synth: /usr/bin/time not found"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "synth: FLOW_HOME not set to the OpenROAD flow"; exit 1; }

work=${INY_SYNTH_WORK:-$repo/obj/synth}
mkdir -p "$work"
cores=${NUM_CORES:-$(nproc)}
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work" NUM_CORES="$cores")

# Wall time and the peak resident memory of the largest process (ABC's mapping) are printed beside the figures.
usage=$work/synth_usage.txt
/usr/bin/time -f "%e %M" -o "$usage" "${flow[@]}" synth

results=$work/results/asap7/iny_dcoh/base
reports=$work/reports/asap7/iny_dcoh/base
INY_LIB_FILES=$("${flow[@]}" --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$INY_LIB_FILES" ] || { echo "synth: slow-corner library list is empty"; exit 1; }
export INY_LIB_FILES
export INY_NETLIST=$results/1_2_yosys.v
export INY_SDC=$repo/syn/iny_dcoh.sdc
export INY_REPORT_DIR=$reports
sta -no_init -exit syn/sta.tcl > "$reports/sta.log" 2>&1 || { tail -20 "$reports/sta.log"; echo "synth: OpenSTA failed"; exit 1; }

python3 syn/report.py "$reports"
read -r seconds peak_kib < "$usage" || { echo "synth: no run time in $usage"; exit 1; }
awk -v s="$seconds" -v k="$peak_kib" 'BEGIN { printf "synth: flow synthesis took %.0f minutes, peak memory %.1f GB\n", s / 60, k / 1048576 }'

