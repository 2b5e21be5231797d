#!/usr/bin/env bash
# Coverage over the given tests: run.sh TEST...
set -u

build=${BUILD:-build/coverage}
data_dir=$build/data
log_dir=$build/logs

if [ "$#" -eq 0 ]; then
  echo "no tests were found"
  echo "coverage: lines 0.0%, branches 0.0%, cover points 0/0"
  exit 1
fi
for tool in verilator verilator_coverage python3 make; do
  command -v "$tool" >/dev/null || {
    echo "missing tool: $tool"
    echo "coverage: lines 0.0%, branches 0.0%, cover points 0/0"
    exit 1
  }
done

# Fresh data and a top-level binary built with coverage
rm -rf "$data_dir" "$log_dir" "$build/annotate"
mkdir -p "$data_dir" "$log_dir"
rm -f "$build/top_tb/obj/Vtb_sw_prml_top"
export COVERAGE_DIR=$data_dir

COVERAGE_TEST=top_build make --no-print-directory BUILD="$build" top-tb >"$log_dir/top_build.log" 2>&1
echo "$?" >"$log_dir/top_build.result"

export build
dv/scripts/run_jobs.sh "${SUITE_JOBS:-4}" "$log_dir" \
  'COVERAGE_TEST=$1 make --no-print-directory BUILD="$build" "test-$1"' "$@"

# Only tests that pass count
passed=()
failed=()
for name in top_build "$@"; do
  rc=1
  [ -f "$log_dir/$name.result" ] && read -r rc _ <"$log_dir/$name.result"
  if [ "$rc" -eq 0 ]; then
    passed+=("$name")
  else
    failed+=("$name")
  fi
done

data_files=()
list_files=()
missing=()
for name in "${passed[@]}"; do
  found=0
  for file in "$data_dir/$name".*.dat; do
    [ -f "$file" ] && data_files+=("$file") && found=1
  done
  [ "$found" = 1 ] || missing+=(--error "$name passed but wrote no coverage data")
  for file in "$data_dir/$name".*.list; do
    [ -f "$file" ] && list_files+=("$file")
  done
done

# Merge, then lcov files of line and branch points and annotated sources
report_args=(${missing[@]+"${missing[@]}"})
if [ "${#data_files[@]}" -gt 0 ]; then
  verilator_coverage --write "$build/merged.dat" "${data_files[@]}" >"$log_dir/merge.log" 2>&1 &&
    verilator_coverage --filter-type line --write-info "$build/line.info" "$build/merged.dat" \
      >>"$log_dir/merge.log" 2>&1 &&
    verilator_coverage --filter-type branch --write-info "$build/branch.info" "$build/merged.dat" \
      >>"$log_dir/merge.log" 2>&1 &&
    verilator_coverage --annotate "$build/annotate" --annotate-min 1 \
      "$build/merged.dat" >>"$log_dir/merge.log" 2>&1
  if [ "$?" -ne 0 ]; then
    cat "$log_dir/merge.log"
    report_args+=(--error "verilator_coverage failed, log $log_dir/merge.log")
  else
    report_args+=(--line-info "$build/line.info" --branch-info "$build/branch.info"
      --data "$build/merged.dat")
  fi
else
  report_args+=(--error "no passing test wrote coverage data")
fi

for name in "${failed[@]}"; do
  report_args+=(--failed "$name")
done
for file in "${list_files[@]}"; do
  report_args+=(--filelist "$(cat "$file")")
done

python3 dv/coverage/report.py "${report_args[@]}" \
  --exclusions dv/coverage/exclusions.txt --plan doc/test_plan.rst --logs "$log_dir" |
  tee "$build/report.txt"
exit "${PIPESTATUS[0]}"
