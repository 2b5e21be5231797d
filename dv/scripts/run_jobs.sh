#!/usr/bin/env bash
# Run COMMAND once per ITEM, JOBS at a time or one per core: run_jobs.sh JOBS DIR COMMAND ITEM...
set -u

jobs=${1:-$(nproc)}
dir=$2
command=$3
shift 3
mkdir -p "$dir"

# The command sees the item as $1. NAME is the item's file name without its extension.
run_job() {
  local item=$1 name start rc
  name=$(basename "$item")
  name=${name%.*}
  start=$(date +%s)
  bash -c "$command" _ "$item" >"$dir/$name.log" 2>&1
  rc=$?
  # Exit status and seconds
  echo "$rc $(($(date +%s) - start))" >"$dir/$name.result"
}
export -f run_job
export dir command

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_job "$1"' _ {}
