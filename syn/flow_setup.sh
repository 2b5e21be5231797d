# Arguments, tools and flow command of the flow scripts, sourced with step set to the script name

if [ "$#" -ne 3 ]; then
  echo "usage: syn/$step.sh TOP FILELIST OUTDIR" >&2
  exit 2
fi

top=$1
root=$(cd "$(dirname "$0")/.." && pwd)
filelist=$(cd "$(dirname "$2")" && pwd)/$(basename "$2")
mkdir -p "$3"
outdir=$(cd "$3" && pwd)

for tool in yosys openroad; do
  command -v "$tool" >/dev/null || { echo "FAIL $step: $tool not found"; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "FAIL $step: FLOW_HOME is not set"; exit 1; }
[ -f "$filelist" ] || { echo "FAIL $step: no file list $filelist"; exit 1; }

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/orfs/config.mk" DESIGN_NAME="$top"
  FILELIST="$filelist" WORK_HOME="$outdir" FLOW_VARIANT="$step" NUM_CORES="${NUM_CORES:-$(nproc)}")
platform=$FLOW_HOME/platforms/ihp-sg13g2

# Slow-corner libraries, with the RAM macro when the netlist holds it
slow_libs() {
  local libs="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
  if grep -q RM_IHPSG13_1P_1024x32_c2_bm_bist "$1"; then
    libs="$libs $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x32_c2_bm_bist_slow_1p08V_125C.lib"
  fi
  echo "$libs"
}
