#!/usr/bin/env bash
# Build a Verilator testbench and run it: vsim.sh BUILD_DIR TOP FILELIST [TB_FILES...] -- [PLUSARGS...]
set -euo pipefail

build_dir=$1
top=$2
filelist=$3
shift 3

sources=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  sources+=("$1")
  shift
done
[ $# -gt 0 ] && shift

mkdir -p "$build_dir"
verilator --binary --timing --assert -j "${VSIM_JOBS:-2}" \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  ${VSIM_FLAGS:-} \
  -Mdir "$build_dir/obj" --top-module "$top" \
  -f "$filelist" "${sources[@]}" >"$build_dir/build.log" 2>&1 || {
  tail -n 40 "$build_dir/build.log"
  echo "FAIL $top build"
  exit 1
}

set +e
"$build_dir/obj/V$top" +verilator+rand+reset+2 +verilator+seed+"${VSIM_SEED:-1}" "$@" 2>&1 | tee "$build_dir/run.log"
rc=${PIPESTATUS[0]}
set -e

if [ "$rc" -ne 0 ] || ! grep -q '^PASS' "$build_dir/run.log" || grep -q '^FAIL' "$build_dir/run.log"; then
  exit 1
fi
