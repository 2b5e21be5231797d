#!/usr/bin/env bash
# Verilator -Wall and slang on each file list; the top module is named after the list
set -u

work=${BUILD:-build}/lint
mkdir -p "$work"
failed=0

for list in "$@"; do
  top=$(basename "$list" .f)
  if verilator --lint-only -Wall --top-module "$top" -f "$list" >"$work/$top.verilator.log" 2>&1; then
    echo "PASS  verilator $top"
  else
    failed=$((failed + 1))
    echo "FAIL  verilator $top"
    head -n 30 "$work/$top.verilator.log" | sed 's/^/      /'
  fi

  if slang --top "$top" -f "$list" >"$work/$top.slang.log" 2>&1 &&
    ! grep -q "warning:" "$work/$top.slang.log"; then
    echo "PASS  slang $top"
  else
    failed=$((failed + 1))
    echo "FAIL  slang $top"
    grep -E "error|warning" "$work/$top.slang.log" | head -n 30 | sed 's/^/      /'
  fi
done

[ "$#" -gt 0 ] || { echo "no file lists were found"; exit 1; }
[ "$failed" -eq 0 ]
