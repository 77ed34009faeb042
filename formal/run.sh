#!/usr/bin/env bash
# =============================================================================
# run.sh : run every SymbiYosys task of the formal folder
# =============================================================================

# Usage: formal/run.sh [BUILD_DIR]
# A task passes only when sby reports PASS. A failure, an error, an unknown
# result or a timeout fails the run.

set -uo pipefail

formal_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-$formal_dir/../build/formal}
time_limit=600

mkdir -p "$build_dir"
summary="$build_dir/summary.txt"
: > "$summary"
failures=0

cd "$formal_dir"
for sby_file in *.sby; do
  name=${sby_file%.sby}
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "$sby_file" | awk '{print $1}'); do
    start=$(date +%s)
    timeout "$time_limit" sby -f "$sby_file" --prefix "$build_dir/$name" "$task" \
      > "$build_dir/${name}_$task.log" 2>&1
    status=$?
    seconds=$(( $(date +%s) - start ))
    verdict=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build_dir/${name}_$task.log" | tail -n 1)
    if [[ $status -eq 124 ]]; then
      verdict=TIMEOUT
    fi
    if [[ $status -ne 0 || $verdict != PASS ]]; then
      failures=$((failures + 1))
    fi
    printf '%-28s %-6s %-8s %4d s\n' "$name" "$task" "${verdict:-ERROR}" "$seconds" | tee -a "$summary"
  done
done

if [[ $failures -ne 0 ]]; then
  echo "formal: $failures task(s) failed" | tee -a "$summary"
  exit 1
fi
echo "formal: all tasks passed" | tee -a "$summary"
