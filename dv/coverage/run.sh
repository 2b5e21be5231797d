#!/usr/bin/env bash
# Merge and report the coverage data of a coverage run of the suite: run.sh TEST...
set -u

build=${BUILD:-build/coverage}
data_dir=$build/data
log_dir=$build/logs

if [ "$#" -eq 0 ]; then
  echo "no tests were found"
  echo "coverage: lines 0.0%, branches 0.0%, cover points 0/0"
  exit 1
fi
for tool in verilator_coverage python3; do
  command -v "$tool" >/dev/null || {
    echo "missing tool: $tool"
    echo "coverage: lines 0.0%, branches 0.0%, cover points 0/0"
    exit 1
  }
done

rm -rf "$build/annotate" "$build/merged.dat" "$build/line.info" "$build/branch.info"
report_args=()
[ -d "$data_dir" ] || report_args+=(--error "$data_dir is missing, the suite did not run with coverage")

# Only tests that pass count. The suite's own run left a result and a log for each test.
passed=()
failed=()
known=()
for name in top_build "$@"; do
  if [ ! -f "$log_dir/$name.log" ]; then
    report_args+=(--error "$name left no log in $log_dir")
  fi
  if [ ! -f "$log_dir/$name.result" ]; then
    report_args+=(--error "$name left no result in $log_dir")
    continue
  fi
  read -r rc _ <"$log_dir/$name.result"
  if [ "$rc" -eq 0 ]; then
    passed+=("$name")
  else
    failed+=("$name")
    if [ "$(cat "$log_dir/$name.status" 2>/dev/null)" = KNOWN ]; then
      known+=("$name")
    fi
  fi
done

data_files=()
list_files=()
for name in ${passed[@]+"${passed[@]}"}; do
  found=0
  for file in "$data_dir/$name".*.dat; do
    [ -f "$file" ] && data_files+=("$file") && found=1
  done
  [ "$found" = 1 ] || report_args+=(--error "$name passed but wrote no coverage data")
  for file in "$data_dir/$name".*.list; do
    [ -f "$file" ] && list_files+=("$file")
  done
done

# Merge, then lcov files of line and branch points and annotated sources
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

for name in ${failed[@]+"${failed[@]}"}; do
  report_args+=(--failed "$name")
done
for name in ${known[@]+"${known[@]}"}; do
  report_args+=(--known "$name")
done
for file in ${list_files[@]+"${list_files[@]}"}; do
  report_args+=(--filelist "$(cat "$file")")
done

python3 dv/coverage/report.py "${report_args[@]}" \
  --exclusions dv/coverage/exclusions.txt --plan doc/test_plan.rst --logs "$log_dir" |
  tee "$build/report.txt"
exit "${PIPESTATUS[0]}"
