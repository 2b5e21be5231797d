#!/usr/bin/env bash
# Run every SymbiYosys job given, PROOF_JOBS at a time; each must end in PASS
set -u

work=${BUILD:-build}/formal
mkdir -p "$work"

if [ "$#" -eq 0 ]; then
  echo "no proofs were found"
  exit 1
fi

prove() {
  local name
  name=$(basename "$1" .sby)
  # hold_exit takes about 13 minutes of abc pdr on a loaded machine
  cd "$(dirname "$1")" && timeout 2400 sby -f -d "$OLDPWD/$work/$name" "$name.sby"
}
export -f prove
export work

rm -f "$work"/*.result
dv/scripts/run_jobs.sh "${PROOF_JOBS:-}" "$work" 'prove "$1"' "$@"

passed=0
failed=0
for job in "$@"; do
  name=$(basename "$job" .sby)
  rc=1
  [ -f "$work/$name.result" ] && read -r rc _ <"$work/$name.result"
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$work/$name.log"; then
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
