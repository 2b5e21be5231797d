#!/usr/bin/env bash
# Run the built top-level testbench on one case: run_top.sh BUILD_DIR NAME [PLUSARGS...]
set -euo pipefail

build_dir=$1
name=$2
shift 2

binary=$build_dir/obj/Vtb_sw_prml_top
log=$build_dir/$name.log
if [ ! -x "$binary" ]; then
  echo "FAIL $name testbench not built"
  exit 1
fi

# Coverage data of this test, when the binary was built for make coverage
coverage_args=()
if [ -n "${COVERAGE_DIR:-}" ]; then
  mkdir -p "$COVERAGE_DIR"
  coverage_args=(+verilator+coverage+file+"$COVERAGE_DIR/${COVERAGE_TEST:-$name}.top.dat")
fi

set +e
"$binary" +verilator+rand+reset+2 +verilator+seed+"${VSIM_SEED:-1}" +name="$name" \
  ${coverage_args[@]+"${coverage_args[@]}"} "$@" 2>&1 | tee "$log"
rc=${PIPESTATUS[0]}
set -e

failed=()
if [ "$rc" -ne 0 ] || ! grep -q "^PASS $name\$" "$log" || grep -q '^FAIL' "$log"; then
  grep -q '^ERROR .*watchdog:' "$log" && failed+=(watchdog)
  grep '^ERROR' "$log" | grep -qv 'watchdog:' && failed+=(model_compare)
  grep -qi 'assertion failed' "$log" && failed+=(assertion)
  [ "${#failed[@]}" -gt 0 ] || failed=(testbench)
fi

# Verdict line for run_suite.sh. None of these checks can be waived.
if [ -n "${VERDICT_DIR:-}" ] && [ -n "${TEST_NAME:-}" ]; then
  mkdir -p "$VERDICT_DIR"
  if [ "${#failed[@]}" -gt 0 ]; then
    echo "testbench FAIL ${failed[*]}" >>"$VERDICT_DIR/$TEST_NAME.verdict"
  else
    echo "testbench PASS" >>"$VERDICT_DIR/$TEST_NAME.verdict"
  fi
fi
[ "${#failed[@]}" -eq 0 ]
