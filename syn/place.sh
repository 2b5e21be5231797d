#!/usr/bin/env bash
# Take one unit through the flow's placement and post-placement repair and time both at the slow
# corner: place.sh TOP FILELIST OUTDIR
set -euo pipefail

if [ "$#" -ne 3 ]; then
  echo "usage: syn/place.sh TOP FILELIST OUTDIR" >&2
  exit 2
fi

top=$1
root=$(cd "$(dirname "$0")/.." && pwd)
filelist=$(cd "$(dirname "$2")" && pwd)/$(basename "$2")
mkdir -p "$3"
outdir=$(cd "$3" && pwd)

for tool in yosys openroad; do
  command -v "$tool" >/dev/null || { echo "FAIL place: $tool not found"; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "FAIL place: FLOW_HOME is not set"; exit 1; }
[ -f "$filelist" ] || { echo "FAIL place: no file list $filelist"; exit 1; }

# Stock targets with the layout configuration: place ends with detailed placement after the
# resizer's repair_design, and place_repair_timing runs repair_timing on that placement
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/orfs/config.mk" DESIGN_NAME="$top"
  FILELIST="$filelist" WORK_HOME="$outdir" FLOW_VARIANT=place NUM_CORES="${NUM_CORES:-2}")
results=$outdir/results/ihp-sg13g2/$top/place
platform=$FLOW_HOME/platforms/ihp-sg13g2

for step in place place_repair_timing; do
  "${flow[@]}" "$step" >"$outdir/$step.log" 2>&1 || {
    tail -n 30 "$outdir/$step.log"
    echo "FAIL place: flow target $step failed, log $outdir/$step.log"
    exit 1
  }
done

# Slow-corner libraries, with the RAM macro when the design holds it
libs="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
if grep -q RM_IHPSG13_1P_1024x32_c2_bm_bist "$results/1_2_yosys.v"; then
  libs="$libs $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x32_c2_bm_bist_slow_1p08V_125C.lib"
fi

for stage in 3_5_place_dp 3_6_place_repair_timing; do
  [ -f "$results/$stage.odb" ] || { echo "FAIL place: no database $results/$stage.odb"; exit 1; }
  SW_ODB=$results/$stage.odb SW_SDC=$root/syn/constraints.sdc SW_LIBS=$libs SW_RC=$platform/setRC.tcl \
    SW_REPORT=$outdir/timing_$stage.rpt \
    openroad -no_init -no_splash -exit "$root/syn/sta_floorplan.tcl" >"$outdir/sta_$stage.log" 2>&1 || {
    tail -n 30 "$outdir/sta_$stage.log"
    echo "FAIL place: OpenROAD timing of $stage failed, log $outdir/sta_$stage.log"
    exit 1
  }
  slack=$(awk '/^setup_slack/ {print $2}' "$outdir/timing_$stage.rpt")
  [ -n "$slack" ] || { echo "FAIL place: no slack in $outdir/timing_$stage.rpt"; exit 1; }
  echo "$top $stage $(grep -E '^(cells|setup_slack|reset_setup_slack)' "$outdir/timing_$stage.rpt" | tr '\n' ' ')"
done

if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "FAIL place $top setup slack $slack ns after placement repair"
  exit 1
fi
echo "PASS place $top setup slack $slack ns after placement repair"
