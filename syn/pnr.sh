#!/usr/bin/env bash
# Lay out one unit with the OpenROAD flow and check routing and timing at both corners: pnr.sh TOP OUTDIR
set -euo pipefail

if [ "$#" -ne 2 ]; then
  echo "usage: syn/pnr.sh TOP OUTDIR" >&2
  exit 2
fi

top=$1
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$2"
outdir=$(cd "$2" && pwd)
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/orfs/config.mk" DESIGN_NAME="$top" \
  WORK_HOME="$outdir" FLOW_VARIANT=base NUM_CORES="${NUM_CORES:-$(nproc)}" >"$outdir/pnr.log" 2>&1 || {
  tail -n 30 "$outdir/pnr.log"
  echo "FAIL pnr $top: flow stopped, log $outdir/pnr.log"
  exit 1
}

# Sign-off numbers from the flow's metrics, every one of them must be present
python3 - "$outdir/logs/ihp-sg13g2/$top/base" "$top" <<'PY'
import json, pathlib, sys

logs, top = pathlib.Path(sys.argv[1]), sys.argv[2]
metrics = {}
for name in ("5_2_route.json", "6_report.json"):
    path = logs / name
    if not path.exists():
        sys.exit(f"FAIL pnr {top}: no {path}")
    metrics.update(json.loads(path.read_text()))

failures = []
checks = {
    "setup": [k for k in metrics if k.startswith("finish__timing__setup__ws")],
    "hold": [k for k in metrics if k.startswith("finish__timing__hold__ws")],
    "drc": [k for k in metrics if k == "detailedroute__route__drc_errors"],
}
for kind, keys in checks.items():
    if not keys:
        failures.append(f"no {kind} metric")
    for key in keys:
        value = float(metrics[key])
        print(f"{key} {value}")
        if (kind == "drc" and value != 0) or (kind != "drc" and value < 0):
            failures.append(f"{key} = {value}")
if failures:
    sys.exit(f"FAIL pnr {top}: " + ", ".join(failures))
print(f"PASS pnr {top}")
PY
