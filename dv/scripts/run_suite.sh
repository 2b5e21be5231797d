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

rm -f "$log_dir"/*.result "$log_dir"/*.status
names=("$@")

# Each step of a test adds a line to its verdict file: the step, PASS or FAIL, and the
# checks it failed
verdict_dir=$(mkdir -p "$log_dir/verdicts" && cd "$log_dir/verdicts" && pwd)
rm -f "$verdict_dir"/*.verdict
export VERDICT_DIR=$verdict_dir

# Checks that a line of the known-failure list can never waive. Unflagged wrong bits
# (silent_errors and its kin) are waived only where a line names them, and the README
# lists every such test as sending unflagged wrong bits.
enforced="model_compare watchdog assertion testbench slips misframed misframed_unflagged"
enforced+=" unaligned_bits defect_slips lost_bits duplicated_bits"

# Coverage run: fresh data, and the top-level testbench rebuilt with coverage before any
# test starts, because parallel tests would otherwise each try to build it
if [ -n "${COVERAGE_DIR:-}" ]; then
  rm -rf "$COVERAGE_DIR"
  mkdir -p "$COVERAGE_DIR"
  rm -f "${BUILD:-build}/top_tb/obj/Vtb_sw_prml_top"
  dv/scripts/run_jobs.sh 1 "$log_dir" 'COVERAGE_TEST=$1 TEST_NAME=$1 make --no-print-directory top-tb' top_build
  dv/scripts/run_jobs.sh "${SUITE_JOBS:-}" "$log_dir" \
    'COVERAGE_TEST=$1 TEST_NAME=$1 make --no-print-directory "test-$1"' "$@"
  names=(top_build "$@")
else
  dv/scripts/run_jobs.sh "${SUITE_JOBS:-}" "$log_dir" 'TEST_NAME=$1 make --no-print-directory "test-$1"' "$@"
fi

# Checks that NAME failed by its verdict file, one a line. A test that failed with no
# verdict, or with no failed check in it, gets a name for that instead.
failed_checks() {
  local file=$verdict_dir/$1.verdict
  if [ ! -s "$file" ]; then
    echo no_verdict
    return
  fi
  awk '$2 == "FAIL" { named = 0; for (i = 3; i <= NF; i++) { print $i; named = 1 }
                      if (!named) print $1 "_unnamed"; found = 1 }
       $2 != "PASS" && $2 != "FAIL" { print "unreadable_verdict"; found = 1 }
       END { if (!found) print "no_failed_check" }' "$file" | sort -u
}

# Targets waived by the known-failure line of NAME, one a line
waived_checks() {
  [ -f "$known_file" ] || return 0
  awk -F '\t' -v name="$1" '$1 == name { n = split($2, list, ","); for (i = 1; i <= n; i++) print list[i] }' \
    "$known_file"
}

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

  status=FAIL
  if [ "$rc" -eq 0 ]; then
    status=PASS
    passed=$((passed + 1))
    if [ "$is_known" = 1 ]; then
      echo "PASS  $name (${seconds}s), listed in $known_file but passes now"
    else
      echo "PASS  $name (${seconds}s)"
    fi
  else
    checks=$(failed_checks "$name" | tr '\n' ' ')
    open=""
    if [ "$is_known" = 1 ]; then
      waived=" $(waived_checks "$name" | tr '\n' ' ') "
      for check in $checks; do
        case " $enforced " in *" $check "*) open="$open $check"; continue ;; esac
        case "$waived" in *" $check "*) ;; *) open="$open $check" ;; esac
      done
      if [ -z "$open" ]; then
        status=KNOWN
      fi
    fi

    if [ "$status" = KNOWN ]; then
      known=$((known + 1))
      echo "KNOWN $name (${seconds}s) fails ${checks% }, waived in $known_file"
    else
      failed=$((failed + 1))
      if [ "$is_known" = 1 ]; then
        echo "FAIL  $name (${seconds}s) fails ${checks% }, not waived:${open}, log $log_dir/$name.log"
      else
        echo "FAIL  $name (${seconds}s) fails ${checks% }, log $log_dir/$name.log"
      fi
      tail -n 20 "$log_dir/$name.log" | sed 's/^/      /'
    fi
  fi
  echo "$status" >"$log_dir/$name.status"
done

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
