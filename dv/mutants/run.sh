#!/usr/bin/env bash
# Apply each mutant of dv/mutants/mutants.tsv to a copy of the repository and run its test: run.sh [ID...]
set -uo pipefail

table=dv/mutants/mutants.tsv
out=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-900}
rm -rf "$out"
mkdir -p "$out"
results=$out/results.tsv
printf 'id\tfile\tline\ttest\tresult\n' >"$results"

[ -f "$table" ] || {
  echo "FAIL mutants: $table is missing"
  exit 1
}

wanted=" $* "
killed=0
survived=0
broken=0
skipped=0

while IFS=$'\t' read -r id file line class operator old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && [[ "$wanted" != *" $id "* ]]; then
    continue
  fi

  # Rows whose test does not exist yet wait for their unit
  if ! make -n "test-$test" >/dev/null 2>&1; then
    result="no test"
    skipped=$((skipped + 1))
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$result" | tee -a "$results"
    continue
  fi

  # A test that fails on the clean design cannot kill anything
  baseline=$out/baseline-$test
  if [ ! -f "$baseline/result" ]; then
    rm -rf "$baseline"
    mkdir -p "$baseline"
    rsync -a --exclude=/build --exclude=/.git ./ "$baseline/"
    if (cd "$baseline" && timeout "$limit" make --no-print-directory "test-$test") >"$baseline/test.log" 2>&1; then
      echo pass >"$baseline/result"
    else
      echo fail >"$baseline/result"
    fi
  fi
  if [ "$(cat "$baseline/result")" != pass ]; then
    result="test fails unmutated"
    broken=$((broken + 1))
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$result" | tee -a "$results"
    continue
  fi

  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude=/build --exclude=/.git ./ "$copy/"

  # The line may have moved since the draw, so a unique exact match elsewhere is taken
  target=$line
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    matches=$(grep -nxF -- "$old" "$copy/$file" | cut -d: -f1)
    if [ "$(printf '%s\n' "$matches" | grep -c .)" = 1 ]; then
      target=$matches
    else
      target=
    fi
  fi

  if [ -z "$target" ]; then
    result="line gone"
    broken=$((broken + 1))
  else
    NEW="$new" awk -v target="$target" 'FNR == target { print ENVIRON["NEW"]; next } { print }' \
      "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
    (cd "$copy" && timeout "$limit" make --no-print-directory "test-$test") >"$copy/test.log" 2>&1
    rc=$?
    if grep -q "FAIL .* build\|%Error.*: Cannot\|syntax error" "$copy/test.log"; then
      result="build error"
      broken=$((broken + 1))
    elif [ "$rc" = 124 ]; then
      result="killed (time-out)"
      killed=$((killed + 1))
    elif [ "$rc" != 0 ]; then
      result=killed
      killed=$((killed + 1))
    else
      result=survived
      survived=$((survived + 1))
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$target" "$test" "$result" | tee -a "$results"
done <"$table"

echo "mutants: $killed killed, $survived survived, $broken not run (build error, line gone or failing test), $skipped without a test"
if [ "$survived" -gt 0 ] || [ "$broken" -gt 0 ] || [ "$killed" = 0 ]; then
  echo "FAIL mutants"
  exit 1
fi
echo "PASS mutants"
