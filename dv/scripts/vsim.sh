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

# Coverage build for make coverage, one data file per test
coverage_flags=()
coverage_args=()
if [ -n "${COVERAGE_DIR:-}" ]; then
  coverage_name=${COVERAGE_TEST:-$(basename "$build_dir")}
  coverage_flags=(--coverage-line --coverage-user)
  coverage_args=(+verilator+coverage+file+"$COVERAGE_DIR/$coverage_name.vsim.dat")
  mkdir -p "$COVERAGE_DIR"
  echo "$filelist" >"$COVERAGE_DIR/$coverage_name.vsim.list"
fi

mkdir -p "$build_dir"
verilator --binary --timing --assert -j "${VSIM_JOBS:-2}" \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  ${VSIM_FLAGS:-} ${coverage_flags[@]+"${coverage_flags[@]}"} \
  -Mdir "$build_dir/obj" --top-module "$top" -Idv/units/common \
  -f "$filelist" "${sources[@]}" >"$build_dir/build.log" 2>&1 || {
  tail -n 40 "$build_dir/build.log"
  echo "FAIL $top build"
  exit 1
}

set +e
"$build_dir/obj/V$top" +verilator+rand+reset+2 +verilator+seed+"${VSIM_SEED:-1}" \
  ${coverage_args[@]+"${coverage_args[@]}"} "$@" 2>&1 | tee "$build_dir/run.log"
rc=${PIPESTATUS[0]}
set -e

if [ "$rc" -ne 0 ] || ! grep -q '^PASS' "$build_dir/run.log" || grep -q '^FAIL' "$build_dir/run.log"; then
  exit 1
fi
