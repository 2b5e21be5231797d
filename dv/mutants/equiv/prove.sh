#!/usr/bin/env bash
# Prove a mutant equivalent to the design with eqy: prove.sh ID MUTANT_ROOT
set -euo pipefail

id=$1
mutant=$(cd "$2" && pwd)
root=$(pwd)
config=dv/mutants/equiv/$id.eqy
list=$(sed -n 's/^# file list: //p' "$config")
work=$mutant/equiv
jobs=${EQY_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1
[ -n "$list" ] && [ -f "$list" ] || {
  echo "FAIL equiv $id: no file list named in $config"
  exit 1
}

# Both file lists are rebased on their own tree, because eqy reads them from one directory
rebase() {
  awk -v base="$1" '
    /^\+incdir\+/ { sub(/^\+incdir\+/, ""); print "+incdir+" base "/" $0; next }
    NF { print base "/" $0 }' "$1/$2"
}

rm -rf "$work"
mkdir -p "$work"
rebase "$root" "$list" >"$work/gold.f"
rebase "$mutant" "$list" >"$work/gate.f"
cp "$config" "$work/equiv.eqy"

(cd "$work" && eqy -f -j "$jobs" -d eqy equiv.eqy) >"$work/eqy.log" 2>&1 || true
if grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "PASS equiv $id"
else
  tail -n 20 "$work/eqy.log"
  echo "FAIL equiv $id"
  exit 1
fi
