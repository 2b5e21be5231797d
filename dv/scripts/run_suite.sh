#!/usr/bin/env bash
# Run make test-NAME for each name, print one line per test and a closing summary
set -u

log_dir=${BUILD:-build}/logs
mkdir -p "$log_dir"
known_file=dv/known_failures.txt

passed=0
failed=0
known=0
failures=()

for name in "$@"; do
  start=$(date +%s)
  if make --no-print-directory "test-$name" >"$log_dir/$name.log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  seconds=$(($(date +%s) - start))

  is_known=0
  if [ -f "$known_file" ] && grep -q "^$name[[:space:]]" "$known_file"; then
    is_known=1
  fi

  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    if [ "$is_known" = 1 ]; then
      echo "PASS  $name (${seconds}s) listed as a known failure: remove it from $known_file"
    else
      echo "PASS  $name (${seconds}s)"
    fi
  elif [ "$is_known" = 1 ]; then
    known=$((known + 1))
    echo "KNOWN $name (${seconds}s) fails as listed in $known_file, log $log_dir/$name.log"
  else
    failed=$((failed + 1))
    failures+=("$name")
    echo "FAIL  $name (${seconds}s) log $log_dir/$name.log"
    tail -n 20 "$log_dir/$name.log" | sed 's/^/      /'
  fi
done

if [ "$#" -eq 0 ]; then
  echo "no tests were found"
  exit 1
fi

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
