#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../build/model}
limit=${MODEL_TIMEOUT:-300}
# a regular expression that picks runs and faults by name, all of them when empty
only=${MODEL_ONLY:-}
parallel=${MODEL_JOBS:-1}
mkdir -p "$out"
status=0

build() {
  local name=$1 source=$2
  rumur "$source" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1 \
    && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1
}

# sizes of the two-slot runs, which the two-slot faults start from
msgs_slots="s/^  JOB_SLOTS: 1;/  JOB_SLOTS: 2;/;s/^  PAGES: 3;/  PAGES: 1;/;s/^  REQUESTS: 3;/  REQUESTS: 1;/"
msgs_two="$msgs_slots;s/^  JOBS_LEAVE: false;/  JOBS_LEAVE: true;/"
msgs_fatal_two="$msgs_slots;s/^  FATAL: false;/  FATAL: true;/;s/^  WBS: 2;/  WBS: 1;/;s/^  FLUSH: true;/  FLUSH: false;/"
pipe_two="s/^  JOB_SLOTS: 1;/  JOB_SLOTS: 2;/;s/^  PAGES: 3;/  PAGES: 1;/;s/^  OLDER_PAGES: 3;/  OLDER_PAGES: 1;/"
pipe_caps="s/^  JOB_SLOTS: 1;/  JOB_SLOTS: 2;/;s/^  PAGES: 3;/  PAGES: 2;/;s/^  OLDER_PAGES: 3;/  OLDER_PAGES: 1;/;s/^  OLDER_REQUESTS: 2;/  OLDER_REQUESTS: 1;/;s/^  WBS: 2;/  WBS: 1;/;s/^  LANES_DEPTH: 2;/  LANES_DEPTH: 1;/;s/^  OUT_DEPTH: 2;/  OUT_DEPTH: 1;/;s/^  COPY_DEPTH: 2;/  COPY_DEPTH: 1;/;s/^  BUS_BACKPRESSURE: true;/  BUS_BACKPRESSURE: false;/"

# name, model, sed expression for the size (none for the size in the file), sed expression that
# seeds the fault, message the checker must report
faults=(
  "no_wait_wb|pcache_msgs.m||s/^  WAIT_WB_BEFORE_REFILL: true;/  WAIT_WB_BEFORE_REFILL: false;/|refill saw a stale distance record"
  "two_wb_per_page|pcache_msgs.m||s/^  ONE_WB_PER_PAGE: true;/  ONE_WB_PER_PAGE: false;/|memory is up to date"
  "fill_before_copy|pcache_msgs.m||s/ \& !line\[mshr\[m\].line\].copying//|fill overwrites a record before its write-back copy"
  "victim_while_copying|pcache_msgs.m||s/\& line\[l\].pin = 0 \& !line\[l\].copying;/\& line[l].pin = 0;/|write-back copied another page's record"
  "drain_skips_writes|pcache_msgs.m||s/^  FATAL: false;/  FATAL: true;/;s/^  DRAIN_WAITS_FOR_WRITES: true;/  DRAIN_WAITS_FOR_WRITES: false;/|write response for an entry that expects none"
  "drain_skips_reads|pcache_msgs.m||s/^  FATAL: false;/  FATAL: true;/;/issued\[k\] \& !mshr\[m\]\.done\[k\]) end end)$/d|fill response for an MSHR that expects none"
  "drain_waits_for_unissued|pcache_msgs.m||s/^  FATAL: false;/  FATAL: true;/;s/wb\[w\]\.state != WbIssued end/wb[w].state = WbFree end/|deadlock"
  "pipe_ret_hazard|pcache_pipe.m||s/^  RET_HAZARD_STALL: true;/  RET_HAZARD_STALL: false;/|delivery misses a ret that was already accepted"
  "pipe_fill_before_copy|pcache_pipe.m||s/^  FILL_WAITS_FOR_COPY: true;/  FILL_WAITS_FOR_COPY: false;/|fill overwrites a line before its write-back copy"
  "pipe_no_alloc_bypass|pcache_pipe.m||s/^  BYPASS_ALLOC_PAGE: true;/  BYPASS_ALLOC_PAGE: false;/|registered tag match misses a cached page"
  "pipe_no_evict_bypass|pcache_pipe.m||s/^  BYPASS_EVICTED_LINE: true;/  BYPASS_EVICTED_LINE: false;/|registered tag match names a line of another page"
  "pipe_victim_twice|pcache_pipe.m||s/^  VICTIM_SKIPS_CLAIMED: true;/  VICTIM_SKIPS_CLAIMED: false;/|victim taken in the cycle before is chosen again"
  "slots_lookup_ignores_slot|pcache_msgs.m|$msgs_two|s/^  return line\[l\].state != LineInvalid \& line\[l\].slot = s \& /  return line[l].state != LineInvalid \& /|a request holds a line of its own slot and page"
  "slots_wb_charged_to_evictor|pcache_msgs.m|$msgs_two|s/wb_alloc(v, line\[v\].slot, line\[v\].page);/wb_alloc(v, s, line[v].page);/|memory is up to date"
  "slots_drop_takes_other_lines|pcache_msgs.m|$msgs_two|/^  rule \"drop\"/,/^  end;/s/line\[l\].state = LineValid \& line\[l\].slot = s then/line[l].state = LineValid then/|pin count equals the requests holding the line"
  "slots_clear_takes_other_mshr|pcache_msgs.m|$msgs_fatal_two|/^procedure clear_slot/,/^end;/s/^    if mshr\[m\].busy \& mshr\[m\].slot = s then/    if mshr[m].busy then/|a filling line has exactly one MSHR"
  "slots_clear_drops_other_copy|pcache_msgs.m|$msgs_fatal_two|s/^      line\[l\].copying := exists w: wb_t do .*/      line[l].copying := false;/|write-back copied another page's record"
  "pipe_slots_lookup_ignores_slot|pcache_pipe.m|$pipe_two|s/^  return line\[l\].valid \& line\[l\].slot = s \& line\[l\].page = p;/  return line[l].valid \& line[l].page = p;/|registered tag match misses a cached page"
  "pipe_slots_young_ignores_cap|pcache_pipe.m|$pipe_caps|/^function may_miss/,/^end;/s/^  return .*/  return true;/|the younger slot keeps within its MSHRs"
  "pipe_slots_shared_stall|pcache_pipe.m|$pipe_caps|s/^      look_park := JOB_SLOTS > 1 \& /      look_park := JOB_SLOTS > 1 \& look_slot = 0 \& /|a request that cannot proceed holds the shared action stage"
  "pipe_slots_wb_charged_to_evictor|pcache_pipe.m|$pipe_caps|s/wb_alloc(new_wb, victim, line\[victim\].slot,/wb_alloc(new_wb, victim, look_slot,/|write-back copies another page's record"
  "pipe_slots_drop_takes_other_lines|pcache_pipe.m|$pipe_two;s/^  FLUSH_DROP: false;/  FLUSH_DROP: true;/|s/if line\[l\].valid \& line\[l\].slot = target \& !line\[l\].filling then/if line[l].valid \& !line[l].filling then/|a request holds a line of its own slot"
)

# name, model, sed expression for another size (none for the size in the file)
runs=(
  "pcache_msgs|pcache_msgs.m|"
  "pcache_msgs_fatal|pcache_msgs.m|s/^  FATAL: false;/  FATAL: true;/"
  "pcache_pipe|pcache_pipe.m|"
  "pcache_pipe_flush|pcache_pipe.m|s/^  LINES: 2;/  LINES: 1;/;s/^  MSHRS: 2;/  MSHRS: 1;/;s/^  PAGES: 3;/  PAGES: 2;/;s/^  FLUSH_DROP: false;/  FLUSH_DROP: true;/"
  "pcache_msgs_two|pcache_msgs.m|$msgs_two"
  "pcache_msgs_fatal_two|pcache_msgs.m|$msgs_fatal_two"
  "pcache_pipe_two|pcache_pipe.m|$pipe_two"
  "pcache_pipe_caps|pcache_pipe.m|$pipe_caps"
)

check_run() {
  local model=$1 file=$2 expr=$3 rc
  sed "$expr" "$here/$file" > "$out/$model.m"
  if [ -n "$expr" ] && cmp -s "$here/$file" "$out/$model.m"; then
    echo "FAIL $model: the size edit does not apply"
    return
  fi
  if ! build "$model" "$out/$model.m"; then
    echo "FAIL $model: does not build (see $out/$model.gen.log)"
    return
  fi
  timeout "$limit" "$out/$model" > "$out/$model.log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$model.log"; then
    echo "PASS $model: $(grep -E '^\s+[0-9]+ states' "$out/$model.log" | tr -s ' \t' ' ')"
  elif [ "$rc" -eq 124 ]; then
    echo "FAIL $model: not finished within $limit s"
  else
    echo "FAIL $model: see $out/$model.log"
  fi
}

check_fault() {
  local name=$1 model=$2 sizes=$3 expr=$4 message=$5
  sed "$sizes" "$here/$model" > "$out/fault_$name.base.m"
  sed "$expr" "$out/fault_$name.base.m" > "$out/fault_$name.m"
  if cmp -s "$out/fault_$name.base.m" "$out/fault_$name.m"; then
    echo "FAIL fault $name: the edit does not apply"
    return
  fi
  if ! build "fault_$name" "$out/fault_$name.m"; then
    echo "FAIL fault $name: does not build"
    return
  fi
  timeout "$limit" "$out/fault_$name" > "$out/fault_$name.log" 2>&1
  if grep -q "$message" "$out/fault_$name.log"; then
    echo "PASS fault $name: found"
  else
    echo "FAIL fault $name: not found"
  fi
}

# MODEL_JOBS checks run side by side, each with the checker's own threads
results=()
start() {
  local result=$1
  shift
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  "$@" > "$out/$result.result" 2>&1 &
}

for entry in "${runs[@]}"; do
  IFS='|' read -r model file expr <<< "$entry"
  [[ $model =~ $only ]] || continue
  results+=("$model")
  start "$model" check_run "$model" "$file" "$expr"
done

for entry in "${faults[@]}"; do
  IFS='|' read -r name model sizes expr message <<< "$entry"
  [[ $name =~ $only ]] || continue
  results+=("fault_$name")
  start "fault_$name" check_fault "$name" "$model" "$sizes" "$expr" "$message"
done
wait

for name in "${results[@]}"; do
  cat "$out/$name.result"
  grep -q '^PASS' "$out/$name.result" || status=1
done

exit $status
