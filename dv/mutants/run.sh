#!/usr/bin/env bash
# Apply each mutant of dv/mutants/mutants.tsv to a copy of the repository and run its test: run.sh [ID...]
set -uo pipefail

table=dv/mutants/mutants.tsv
out=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1

[ -f "$table" ] || {
  echo "FAIL mutants: $table is missing"
  exit 1
}

rm -rf "$out"
mkdir -p "$out"
results=$out/results.tsv

# Wait for a free job slot
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# Line to mutate: the drawn number if its text still matches, otherwise the only
# occurrence of the old text, otherwise the one occurrence nearest the drawn number
# within MUTANT_DRIFT lines. The limit keeps a rewritten block from taking the fault
# on some other line with the same text.
drift=${MUTANT_DRIFT:-32}

locate() {
  local path=$1 line=$2 old=$3
  if [ "$(sed -n "${line}p" "$path")" = "$old" ]; then
    echo "$line"
    return
  fi
  grep -nxF -- "$old" "$path" | cut -d: -f1 | awk -v drawn="$line" -v drift="$drift" '
    { gap = $1 > drawn ? $1 - drawn : drawn - $1; count[gap]++; at[gap] = $1; n++ }
    END {
      if (n == 1) {
        print at[gap]
        exit
      }
      best = -1
      for (gap in count) if (best < 0 || gap + 0 < best) best = gap + 0
      if (best >= 0 && best <= drift && count[best] == 1) print at[best]
    }'
}

# Rows to run, in table order
rows=()
declare -A needed
while IFS=$'\t' read -r id file line class operator old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  rows+=("$id")
  if [ ! -f "dv/mutants/equiv/$id.eqy" ] && make -n "test-$test" >/dev/null 2>&1; then
    needed[$test]=1
  fi
done <"$table"

# A test that fails on the clean design cannot kill anything
for test in "${!needed[@]}"; do
  throttle
  (
    baseline=$out/baseline-$test
    mkdir -p "$baseline"
    rsync -a --exclude=/build --exclude=/.git ./ "$baseline/"
    if (cd "$baseline" && timeout "$limit" make --no-print-directory "test-$test") \
      >"$baseline/test.log" 2>&1; then
      echo pass >"$baseline/result"
    else
      echo fail >"$baseline/result"
    fi
  ) &
done
wait

# One row, its outcome left in $out/<id>/result
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id target result rc
  mkdir -p "$copy"
  rsync -a --exclude=/build --exclude=/.git ./ "$copy/"
  target=$(locate "$copy/$file" "$line" "$old")

  if [ -z "$target" ]; then
    result="line gone"
  else
    NEW="$new" awk -v target="$target" 'FNR == target { print ENVIRON["NEW"]; next } { print }' \
      "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
    if [ -f "dv/mutants/equiv/$id.eqy" ]; then
      # A row with an equivalence proof is settled by the proof, not by a test
      if timeout "$limit" dv/mutants/equiv/prove.sh "$id" "$copy" >"$copy/test.log" 2>&1
      then
        result="equivalent"
      else
        result="not proved equivalent"
      fi
    else
      (cd "$copy" && timeout "$limit" make --no-print-directory "test-$test") >"$copy/test.log" 2>&1
      rc=$?
      if grep -q "FAIL .* build\|%Error.*: Cannot\|syntax error" "$copy/test.log"; then
        result="build error"
      elif [ "$rc" = 124 ]; then
        # A wall-clock time-out is no kill, only the testbench's own watchdog is
        result="time-out"
      elif [ "$rc" != 0 ]; then
        result=killed
      else
        result=survived
      fi
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "${target:-$line}" "$test" "$result" >"$copy.result"
}

while IFS=$'\t' read -r id file line class operator old new test; do
  [ "$id" = id ] && continue
  [[ " ${rows[*]} " == *" $id "* ]] || continue
  if [ ! -f "dv/mutants/equiv/$id.eqy" ]; then
    if ! make -n "test-$test" >/dev/null 2>&1; then
      # Rows whose test does not exist yet wait for their unit
      printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "no test" >"$out/$id.result"
      continue
    fi
    if [ "$(cat "$out/baseline-$test/result")" != pass ]; then
      printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "test fails unmutated" \
        >"$out/$id.result"
      continue
    fi
  fi
  throttle
  run_row "$id" "$file" "$line" "$old" "$new" "$test" &
done <"$table"
wait

# Waived rows, at most two, each with its reason: id <tab> reason
waivers=dv/mutants/waivers.tsv
declare -A waived
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [ "$id" = id ] && continue
    [ -n "$reason" ] || {
      echo "FAIL mutants: waiver $id has no reason"
      exit 1
    }
    waived[$id]=1
  done <"$waivers"
fi

# Results in table order, whatever order the jobs finished in
killed=0
survived=0
waived_count=0
broken=0
skipped=0
equivalent=0
printf 'id\tfile\tline\ttest\tresult\n' >"$results"
for id in "${rows[@]}"; do
  if [ ! -f "$out/$id.result" ]; then
    printf '%s\t-\t-\t-\t%s\n' "$id" "no result" >"$out/$id.result"
  fi
  tee -a "$results" <"$out/$id.result"
  case $(cut -f5 "$out/$id.result") in
    killed*) killed=$((killed + 1)) ;;
    survived)
      if [ -n "${waived[$id]:-}" ]; then
        waived_count=$((waived_count + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    "no test") skipped=$((skipped + 1)) ;;
    *) broken=$((broken + 1)) ;;
  esac
done

echo "mutants: $killed killed, $equivalent proved equivalent, $waived_count waived," \
  "$survived survived," \
  "$broken not settled (build error, time-out, line gone, failing test or failed proof)," \
  "$skipped without a test"
if [ "${#waived[@]}" -gt 2 ]; then
  echo "FAIL mutants: ${#waived[@]} waivers, at most two are allowed"
  exit 1
fi
if [ "$survived" -gt 0 ] || [ "$broken" -gt 0 ] || [ "$killed" = 0 ]; then
  echo "FAIL mutants"
  exit 1
fi
echo "PASS mutants"
