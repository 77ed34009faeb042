#!/usr/bin/env bash
# =============================================================================
# run.sh : run the SymbiYosys tasks of the formal folder
# =============================================================================

# Usage: formal/run.sh BUILD_DIR [short|long]
# The tasks named in long_tasks.txt form the long group and every other task
# the short one. A task passes only when sby reports PASS. A failure, an
# error, an unknown result, a timeout or a missing task fails the run.

set -uo pipefail

formal_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-$formal_dir/../build/formal}
group=${2:-short}
jobs=${FORMAL_JOBS:-$(nproc)}
long_list=$formal_dir/long_tasks.txt
known_failures=$formal_dir/../dv/known_failures.txt

# The short limit is wall time on a shared machine, where a task of under ten
# minutes of processor time can take several times that, so it is set at 30
# minutes. A task is put in the long list by its processor time.
case $group in
  short) time_limit=1800 ;;
  long) time_limit=14400 ;;
  *)
    echo "formal: unknown group $group"
    exit 2
    ;;
esac

mkdir -p "$build_dir"
summary="$build_dir/summary.txt"
: > "$summary"
failures=0

# =============================================================================
# Task lists
# =============================================================================

cd "$formal_dir"
all_tasks=()
for sby_file in *.sby; do
  names=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "$sby_file" | awk '{print $1}')
  if [[ -z $names ]]; then
    echo "formal: no tasks in $sby_file" | tee -a "$summary"
    failures=$((failures + 1))
  fi
  for task in $names; do
    all_tasks+=("${sby_file%.sby} $task")
  done
done

long_tasks=()
while read -r name task _; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  long_tasks+=("$name $task")
  if ! printf '%s\n' "${all_tasks[@]}" | grep -qx "$name ${task:-}"; then
    echo "formal: $name ${task:-} of the long group is not a task" | tee -a "$summary"
    failures=$((failures + 1))
  fi
done < "$long_list"

# Every task in order of its measured processor time, longest first, so that
# none is left to run alone at the end
first_tasks=(
  "nfm_rcache_order bmc"
  "nfm_cmd_visibility reach"
  "nfm_cmd_visibility path"
  "nfm_cmd_visibility move"
  "nfm_cmd_visibility bmc"
  "nfm_cmd_visibility stash"
  "nfm_cmd_visibility path_cover"
  "nfm_cmd_path cover"
  "nfm_cmd_visibility cover"
  "nfm_cmd_visibility stash_cover"
  "nfm_rcache_order response_cover"
  "nfm_cmd_path bmc"
  "nfm_rcache_order cover"
  "nfm_cmd_write_log prove"
  "nfm_cmd_write_log cover"
  "nfm_rcache_order cover_writeback"
)
ordered=()
for entry in "${first_tasks[@]}"; do
  printf '%s\n' "${all_tasks[@]}" | grep -qx "$entry" && ordered+=("$entry")
done
for entry in "${all_tasks[@]}"; do
  printf '%s\n' "${first_tasks[@]}" | grep -qx "$entry" || ordered+=("$entry")
done

selected=()
for entry in "${ordered[@]}"; do
  if printf '%s\n' "${long_tasks[@]}" | grep -qx "$entry"; then
    [[ $group == long ]] && selected+=("$entry")
  else
    [[ $group == short ]] && selected+=("$entry")
  fi
done

# =============================================================================
# Runs, side by side
# =============================================================================

run_task() {
  local name=$1 task=$2
  local status seconds processor verdict TIMEFORMAT='%R %U %S'

  # Each task gets a folder of its own, because sby keeps one status database
  # per prefix and tasks that share it fail when they run side by side.
  mkdir -p "$build_dir/$name.$task"
  {
    time timeout "$time_limit" sby -f "$name.sby" --prefix "$build_dir/$name.$task/$name" "$task" \
      > "$build_dir/${name}_$task.log" 2>&1
  } 2> "$build_dir/${name}_$task.time"
  status=$?
  read -r seconds processor < <(awk '{printf "%d %d", $1 + 0.5, $2 + $3 + 0.5}' \
    "$build_dir/${name}_$task.time")
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build_dir/${name}_$task.log" | tail -n 1)
  if [[ $status -eq 124 ]]; then
    verdict=TIMEOUT
  elif [[ $status -ne 0 && $verdict == PASS ]]; then
    verdict=ERROR
  fi
  printf '%-20s %-16s %-8s %5d s wall %5d s processor\n' "$name" "$task" "${verdict:-ERROR}" \
    "$seconds" "$processor" > "$build_dir/${name}_$task.result"
}

results=()
for entry in "${selected[@]}"; do
  read -r name task <<< "$entry"
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  rm -f "$build_dir/${name}_$task.result"
  results+=("$build_dir/${name}_$task.result")
  run_task "$name" "$task" &
done
wait

# =============================================================================
# Verdicts
# =============================================================================

# A task listed in the known failures as formal.<proof>.<task> may fail, and
# is reported as such, and so is a listed task that passes
known=0
known_passed=0
for result in "${results[@]}"; do
  if [[ ! -s $result ]]; then
    echo "formal: no result in $result" | tee -a "$summary"
    failures=$((failures + 1))
    continue
  fi
  read -r name task verdict _ < "$result"
  listed=$(grep -E "^formal\.$name\.$task( |$)" "$known_failures" | cut -d' ' -f2-)
  if [[ $verdict == PASS && -n $listed ]]; then
    echo "$(cat "$result")  known failure passed: $listed" | tee -a "$summary"
    known_passed=$((known_passed + 1))
  elif [[ $verdict == PASS ]]; then
    tee -a "$summary" < "$result"
  elif [[ -n $listed ]]; then
    echo "$(cat "$result")  known failure: $listed" | tee -a "$summary"
    known=$((known + 1))
  else
    tee -a "$summary" < "$result"
    failures=$((failures + 1))
  fi
done

if [[ ${#selected[@]} -eq 0 ]]; then
  echo "formal: no $group tasks" | tee -a "$summary"
  failures=$((failures + 1))
fi

if [[ $failures -ne 0 ]]; then
  echo "formal: $failures $group task(s) failed" | tee -a "$summary"
  exit 1
fi
echo "formal: ${#selected[@]} $group tasks, $known known failures, $known_passed listed tasks passed" |
  tee -a "$summary"
