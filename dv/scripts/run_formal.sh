#!/usr/bin/env bash
# Run every SymbiYosys job given; each must end in PASS
set -u

work=${BUILD:-build}/formal
mkdir -p "$work"
passed=0
failed=0

if [ "$#" -eq 0 ]; then
  echo "no proofs were found"
  exit 1
fi

for job in "$@"; do
  name=$(basename "$job" .sby)
  dir=$(dirname "$job")
  if (cd "$dir" && timeout 900 sby -f -d "$OLDPWD/$work/$name" "$name.sby") >"$work/$name.log" 2>&1 &&
    grep -q "DONE (PASS" "$work/$name.log"; then
    passed=$((passed + 1))
    echo "PASS  $name"
  else
    failed=$((failed + 1))
    echo "FAIL  $name log $work/$name.log"
    tail -n 15 "$work/$name.log" | sed 's/^/      /'
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
