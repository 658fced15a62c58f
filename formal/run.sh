#!/usr/bin/env bash
set -u
out=$1
jobs=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

run_task() {
  local file=${1%%:*} task=${1##*:} dir
  dir=$out/${file}_$task
  rm -rf "$dir"
  local start=$SECONDS
  (cd "$here" && sby -f "$file.sby" "$task" -d "$dir" > "$dir.log" 2>&1)
  local status=MISSING
  if [ -s "$dir/status" ]; then
    status=$(cut -d' ' -f1 "$dir/status")
  fi
  printf '%-8s %-24s %5d s\n' "$status" "$file:$task" $((SECONDS - start))
}
export -f run_task
export out here

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_task {}' | tee "$out/summary.txt"
[ "$(wc -l < "$out/summary.txt")" -eq $# ] && ! grep -qv '^PASS ' "$out/summary.txt"
