#!/usr/bin/env bash
# Run make test-NAME for each name, SUITE_JOBS at a time, then print one line per test and a summary
set -u

log_dir=${BUILD:-build}/logs
mkdir -p "$log_dir"
known_file=dv/known_failures.txt

if [ "$#" -eq 0 ]; then
  echo "no tests were found"
  exit 1
fi

rm -f "$log_dir"/*.result
names=("$@")

# Coverage run: fresh data, and the top-level testbench rebuilt with coverage before any
# test starts, because parallel tests would otherwise each try to build it
if [ -n "${COVERAGE_DIR:-}" ]; then
  rm -rf "$COVERAGE_DIR"
  mkdir -p "$COVERAGE_DIR"
  rm -f "${BUILD:-build}/top_tb/obj/Vtb_sw_prml_top"
  dv/scripts/run_jobs.sh 1 "$log_dir" 'COVERAGE_TEST=$1 make --no-print-directory top-tb' top_build
  dv/scripts/run_jobs.sh "${SUITE_JOBS:-}" "$log_dir" \
    'COVERAGE_TEST=$1 make --no-print-directory "test-$1"' "$@"
  names=(top_build "$@")
else
  dv/scripts/run_jobs.sh "${SUITE_JOBS:-}" "$log_dir" 'make --no-print-directory "test-$1"' "$@"
fi

passed=0
failed=0
known=0
for name in "${names[@]}"; do
  if [ -f "$log_dir/$name.result" ]; then
    read -r rc seconds <"$log_dir/$name.result"
  else
    rc=1
    seconds=0
  fi

  is_known=0
  if [ -f "$known_file" ] && grep -q "^$name[[:space:]]" "$known_file"; then
    is_known=1
  fi

  if [ "$rc" -eq 0 ]; then
    passed=$((passed + 1))
    if [ "$is_known" = 1 ]; then
      echo "PASS  $name (${seconds}s), listed in $known_file but passes now"
    else
      echo "PASS  $name (${seconds}s)"
    fi
  elif [ "$is_known" = 1 ]; then
    known=$((known + 1))
    echo "KNOWN $name (${seconds}s) fails as listed in $known_file, log $log_dir/$name.log"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (${seconds}s) log $log_dir/$name.log"
    tail -n 20 "$log_dir/$name.log" | sed 's/^/      /'
  fi
done

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
