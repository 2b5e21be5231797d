#!/usr/bin/env bash
# Take one unit through the flow's placement and post-placement repair and time both at the slow
# corner: place.sh TOP FILELIST OUTDIR
set -euo pipefail

step=place
source "$(dirname "$0")/flow_setup.sh"

# Stock targets with the layout configuration: place ends with detailed placement after the
# resizer's repair_design, and place_repair_timing runs repair_timing on that placement
results=$outdir/results/ihp-sg13g2/$top/place

for target in place place_repair_timing; do
  "${flow[@]}" "$target" >"$outdir/$target.log" 2>&1 || {
    tail -n 30 "$outdir/$target.log"
    echo "FAIL place: flow target $target failed, log $outdir/$target.log"
    exit 1
  }
done

libs=$(slow_libs "$results/1_2_yosys.v")

for stage in 3_5_place_dp 3_6_place_repair_timing; do
  [ -f "$results/$stage.odb" ] || { echo "FAIL place: no database $results/$stage.odb"; exit 1; }
  SW_PLACED=1 SW_ODB=$results/$stage.odb SW_SDC=$root/syn/constraints.sdc SW_LIBS=$libs SW_RC=$platform/setRC.tcl \
    SW_REPORT=$outdir/timing_$stage.rpt \
    openroad -no_init -no_splash -exit "$root/syn/sta_floorplan.tcl" >"$outdir/sta_$stage.log" 2>&1 || {
    tail -n 30 "$outdir/sta_$stage.log"
    echo "FAIL place: OpenROAD timing of $stage failed, log $outdir/sta_$stage.log"
    exit 1
  }
  slack=$(awk '/^setup_slack/ {print $2}' "$outdir/timing_$stage.rpt")
  [ -n "$slack" ] || { echo "FAIL place: no slack in $outdir/timing_$stage.rpt"; exit 1; }
  echo "$top $stage $(grep -E '^(cells|setup_slack)' "$outdir/timing_$stage.rpt" | tr '\n' ' ')"
done

if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "FAIL place $top setup slack $slack ns after placement repair"
  exit 1
fi
echo "PASS place $top setup slack $slack ns after placement repair"
