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

jobs=${FORMAL_JOBS:-$(nproc)}

run_task() {
  local sby_file=$1 task=$2 name=${1%.sby}
  local start status seconds verdict
  start=$(date +%s)

  # Each task gets a folder of its own, because sby keeps one status database
  # per prefix and tasks that share it fail when they run side by side.
  mkdir -p "$build_dir/$name.$task"
  timeout "$time_limit" sby -f "$sby_file" --prefix "$build_dir/$name.$task/$name" "$task" \
    > "$build_dir/${name}_$task.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build_dir/${name}_$task.log" | tail -n 1)
  if [[ $status -eq 124 ]]; then
    verdict=TIMEOUT
  elif [[ $status -ne 0 && $verdict == PASS ]]; then
    verdict=ERROR
  fi
  printf '%-28s %-12s %-8s %4d s\n' "$name" "$task" "${verdict:-ERROR}" "$seconds" \
    > "$build_dir/${name}_$task.result"
}

# Tasks run side by side, at most one per core
cd "$formal_dir"
results=()
for sby_file in *.sby; do
  name=${sby_file%.sby}
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "$sby_file" | awk '{print $1}'); do
    while (($(jobs -rp | wc -l) >= jobs)); do
      wait -n
    done
    rm -f "$build_dir/${name}_$task.result"
    results+=("$build_dir/${name}_$task.result")
    run_task "$sby_file" "$task" &
  done
done
wait

# A task listed in the known failures as formal.<proof>.<task> may fail, and
# is reported as such.
known_failures=$formal_dir/../dv/known_failures.txt
for result in "${results[@]}"; do
  if [[ ! -s $result ]]; then
    echo "formal: no result in $result" | tee -a "$summary"
    failures=$((failures + 1))
    continue
  fi
  read -r name task verdict _ < "$result"
  if [[ $verdict == PASS ]]; then
    tee -a "$summary" < "$result"
  elif grep -q "^formal\.$name\.$task " "$known_failures"; then
    echo "$(cat "$result")  known failure" | tee -a "$summary"
  else
    tee -a "$summary" < "$result"
    failures=$((failures + 1))
  fi
done

if [[ $failures -ne 0 ]]; then
  echo "formal: $failures task(s) failed" | tee -a "$summary"
  exit 1
fi
echo "formal: all tasks passed" | tee -a "$summary"
