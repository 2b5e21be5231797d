#!/usr/bin/env bash
# Synthesize TOP with the OpenROAD flow, run its floorplan step and its design and timing repair, and
# time the result at the slow corner: synth.sh TOP FILELIST OUTDIR
set -euo pipefail

step=synth
source "$(dirname "$0")/flow_setup.sh"

# Yosys and the floorplan step through the flow with the layout configuration, so that synthesis
# matches the layout runs
"${flow[@]}" synth >"$outdir/synth.log" 2>&1 || {
  tail -n 30 "$outdir/synth.log"
  echo "FAIL synth: Yosys step failed, log $outdir/synth.log"
  exit 1
}

netlist=$outdir/results/ihp-sg13g2/$top/synth/1_2_yosys.v
[ -f "$netlist" ] || { echo "FAIL synth: no netlist $netlist"; exit 1; }

odb=$outdir/results/ihp-sg13g2/$top/synth/2_1_floorplan.odb
"${flow[@]}" "$odb" >"$outdir/floorplan.log" 2>&1 || {
  tail -n 30 "$outdir/floorplan.log"
  echo "FAIL synth: floorplan step failed, log $outdir/floorplan.log"
  exit 1
}
[ -f "$odb" ] || { echo "FAIL synth: no floorplan database $odb"; exit 1; }

libs=$(slow_libs "$netlist")

SW_ODB=$odb SW_SDC=$root/syn/constraints.sdc SW_LIBS=$libs SW_RC=$platform/setRC.tcl \
  SW_REPORT=$outdir/timing.rpt \
  openroad -no_init -no_splash -exit "$root/syn/sta_floorplan.tcl" >"$outdir/sta.log" 2>&1 || {
  tail -n 30 "$outdir/sta.log"
  echo "FAIL synth: OpenROAD timing failed, log $outdir/sta.log"
  exit 1
}

grep -E '^(cells|area|wns|tns|setup_slack|hold_slack)' "$outdir/timing.rpt"
slack=$(awk '/^setup_slack/ {print $2}' "$outdir/timing.rpt")
[ -n "$slack" ] || { echo "FAIL synth: no slack in $outdir/timing.rpt"; exit 1; }
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "FAIL synth $top setup slack $slack ns"
  exit 1
fi
echo "PASS synth $top setup slack $slack ns"
