#!/usr/bin/env bash
# Run every SymbiYosys job given, PROOF_JOBS at a time; each must end in PASS
set -u

work=${BUILD:-build}/formal
jobs=${PROOF_JOBS:-$(nproc)}
mkdir -p "$work"

if [ "$#" -eq 0 ]; then
  echo "no proofs were found"
  exit 1
fi

prove() {
  local job=$1 name dir
  name=$(basename "$job" .sby)
  dir=$(dirname "$job")
  if (cd "$dir" && timeout 1200 sby -f -d "$OLDPWD/$work/$name" "$name.sby") >"$work/$name.log" 2>&1 &&
    grep -q "DONE (PASS" "$work/$name.log"; then
    echo PASS >"$work/$name.result"
  else
    echo FAIL >"$work/$name.result"
  fi
}
export -f prove
export work

rm -f "$work"/*.result
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'prove {}'

passed=0
failed=0
for job in "$@"; do
  name=$(basename "$job" .sby)
  if [ "$(cat "$work/$name.result" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  else
    failed=$((failed + 1))
    echo "FAIL  $name log $work/$name.log"
    tail -n 15 "$work/$name.log" 2>/dev/null | sed 's/^/      /'
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
