#!/usr/bin/env bash
# =============================================================================
# run.sh
# Check the record path Murphi models
# =============================================================================
#
# Usage: model/run.sh [BUILD_DIR]
# Each model must pass, and each bug copy must fail with its expected error.

set -euo pipefail

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-/work/build/model}
time_limit=300

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "$tool not found; rumur comes from the Debian package rumur" >&2
    exit 1
  fi
done

mkdir -p "$build_dir"
summary="$build_dir/summary.txt"
: > "$summary"
failures=0
run_start=$(date +%s)

# Translate, compile and run one model; $3 is "pass" or the expected error
# text, and any further arguments go to rumur
check() {
  local name=$1 source=$2 expect=$3
  shift 3
  local c_file="$build_dir/$name.c" binary="$build_dir/$name" log="$build_dir/$name.log"
  local start end status states seconds verdict found

  rumur "$@" "$source" --output "$c_file" > "$build_dir/$name.rumur.log" 2>&1
  cc -O2 -mcx16 -o "$binary" "$c_file" -lpthread

  start=$(date +%s)
  status=0
  timeout "$time_limit" "$binary" > "$log" 2>&1 || status=$?
  end=$(date +%s)

  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .* rules fired.*/\1/p' "$log" | tail -n 1)
  found=$(awk '/error trace for the error:/ {getline; getline; sub(/^[[:space:]]+/, ""); print; exit}' "$log")
  seconds=$((end - start))

  if [ "$status" -eq 124 ]; then
    verdict="FAIL timeout"
  elif [ "$expect" = pass ]; then
    if grep -q "No error found" "$log"; then verdict="pass"; else verdict="FAIL ${found:-no result}"; fi
  elif [ -n "$found" ] && [[ "$found" == *"$expect"* ]]; then
    verdict="caught"
    grep -E '^(Startstate|Rule) ' "$log" > "$build_dir/$name.trace" || true
  else
    verdict="FAIL expected '$expect', got '${found:-no error}'"
  fi

  printf '%-28s %-10s states %-10s %4ss  %s\n' "$name" "$verdict" "${states:-?}" "$seconds" "$found" | tee -a "$summary"
  case $verdict in pass|caught) ;; *) failures=$((failures + 1)) ;; esac
}

# Copy a model with one rule removed; the sed script must change the text.
# $1 names a model in the model folder or a sized copy in the build folder.
mutate() {
  local base=$1 name=$2 script=$3 source
  source=$model_dir/$base.m
  [ -f "$source" ] || source=$build_dir/$base.m
  sed -e "$script" "$source" > "$build_dir/$name.m"
  if cmp -s "$build_dir/$name.m" "$source"; then
    printf '%-28s %s\n' "$name" "FAIL bug copy is identical to $base" | tee -a "$summary"
    failures=$((failures + 1))
    return 1
  fi
}

# The pipeline model runs at two sizes. Size B, as written, has two ways and
# two records, so that a hit waits in X while a chain replays. Size A has one
# way and three records, so that misses of several records park in a full
# set, and it drops the covers of a hit held in X, which need two ways, and
# adds the cover of a claimed set, which needs a full set.
pipe_a_script='s/^  REC_COUNT     : 2;/  REC_COUNT     : 3;/
s/^  WAY_COUNT     : 2;/  WAY_COUNT     : 1;/
/^cover "operation held in X by the replay port"$/,/;$/d
/^cover "held operation behind one on its own line"$/,/;$/d
/^-- The tail entry.s record has a valid line/,/^-- as a hit$/d
/^cover "hit parked while X is held"$/,/;$/d
/^cover "miss parked for want of a tracker"$/,/;$/d
/^cover "replay taken after X.s turn"$/,/;$/d
$a\
\
-- A full set of one way, so a parked miss claims it\
cover "parked miss holds its set"\
  Claimed() \& !isundefined(tstage.kind) \& !tretry \& IsRecordOp(tstage);'
mutate nfm_rcache_pipe nfm_rcache_pipe_a "$pipe_a_script"

# Models, translated with the default options
check nfm_rcache_msg    "$model_dir/nfm_rcache_msg.m"    pass
check nfm_rcache_pipe   "$model_dir/nfm_rcache_pipe.m"   pass
check nfm_rcache_pipe_a "$build_dir/nfm_rcache_pipe_a.m" pass

# Bug copies, with full states in their traces and without symmetry
# reduction, so that each record and tracker keeps its name along the trace
trace_options="--symmetry-reduction off --counterexample-trace full"

# Bug copies of the message model
while IFS='#' read -r name script expect; do
  [ -z "$name" ] && continue
  if mutate nfm_rcache_msg "$name" "$script"; then
    check "$name" "$build_dir/$name.m" "$expect" $trace_options
  fi
done <<'EOF'
msg_wait_b#/-- \[wait-b\]$/d#ownership: one DRAM transaction per record
msg_credit#/-- \[credit\]$/d#data:
msg_replay_order#/-- \[replay-order\]$/d#order:
msg_victim_tracker#/-- \[victim-no-tracker\]$/d#ownership:
msg_replay_port#s/= T_FILL -- \[replay-port\]/= T_FILL \& isundefined(tag.kind)/#deadlock
msg_flush_point#s/fl_state := F_DRAIN; -- \[drain\]/fl_state := F_WALK; fl_way := 0;/#flush:
msg_flush_trackers#/-- \[drain-trackers\]$/d#flush:
msg_flush_joined#/-- \[note-joined\]$/d#flush:
msg_flush_evict#s/wb.flag := fl_state = F_DRAIN | fl_state = F_WALK; -- \[flag-new\]/wb.flag := false;/#flush:
EOF

# Bug copies of the pipeline model, at size A unless named with _b
while IFS='#' read -r name script expect; do
  [ -z "$name" ] && continue
  base=nfm_rcache_pipe_a
  [[ $name == *_b ]] && base=nfm_rcache_pipe
  if mutate "$base" "$name" "$script"; then
    check "$name" "$build_dir/$name.m" "$expect" $trace_options
  fi
done <<'EOF'
pipe_snoop_hold_b#/-- \[snoop-hold\]$/d#data:
pipe_snoop_read#/-- \[snoop-read\]$/d#data:
pipe_join_last#s/ \& !(t_join \& t_jtrk = e_trk) then -- \[join-last\]/ then/#data: every accepted operation
pipe_victim_inflight#/-- \[victim-inflight\]$/d#ownership:
pipe_replay_array_b#/-- \[replay-array\]$/d#data: operation reached nfm_exec without its line
pipe_wait_b#/-- \[wait-b\]$/d#ownership: one DRAM transaction per record
pipe_flush_point#s/fl_state := F_DRAIN; -- \[drain\]/fl_state := F_WALK; fl_way := 0;/#flush:
pipe_flush_evict#s/wb.flag := fl_state = F_DRAIN | fl_state = F_WALK; -- \[flag-new\]/wb.flag := false;/#flush:
pipe_flush_write#s/if !isundefined(e2.way) \& e2.way = t_way then -- \[flush-wait-write\]/if false then/#flush:
pipe_park_record#s/ then -- \[park-record\]/ \& false then/#order:
pipe_park_room#s/ \& park_count < PARK_SIZE -- \[park-room\]//#park:
pipe_wake_tracker#/-- \[wake-tracker\]$/d#deadlock
pipe_wake_b#/-- \[wake-b\]$/d#deadlock
EOF

echo "all checks took $(( $(date +%s) - run_start ))s, summary in $summary"
if [ "$failures" -ne 0 ]; then
  echo "$failures model check(s) failed" >&2
  exit 1
fi
