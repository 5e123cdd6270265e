#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../build/model}
limit=${MODEL_TIMEOUT:-300}
mkdir -p "$out"
status=0

build() {
  local name=$1 source=$2
  rumur "$source" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1 \
    && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1
}

# name, model, sed expression that seeds the fault, message the checker must report
faults=(
  "no_wait_wb|pcache_msgs.m|s/^  WAIT_WB_BEFORE_REFILL: true;/  WAIT_WB_BEFORE_REFILL: false;/|refill saw a stale distance record"
  "two_wb_per_page|pcache_msgs.m|s/^  ONE_WB_PER_PAGE: true;/  ONE_WB_PER_PAGE: false;/|memory is up to date"
  "fill_before_copy|pcache_msgs.m|s/ \& !line\[mshr\[m\].line\].copying//|fill overwrites a record before its write-back copy"
  "victim_while_copying|pcache_msgs.m|s/\& line\[l\].pin = 0 \& !line\[l\].copying;/\& line[l].pin = 0;/|write-back copied another page's record"
  "drain_skips_writes|pcache_msgs.m|s/^  FATAL: false;/  FATAL: true;/;s/^  DRAIN_WAITS_FOR_WRITES: true;/  DRAIN_WAITS_FOR_WRITES: false;/|write response for an entry that expects none"
  "drain_skips_reads|pcache_msgs.m|s/^  FATAL: false;/  FATAL: true;/;/issued\[k\] \& !mshr\[m\]\.done\[k\]) end end)$/d|fill response for an MSHR that expects none"
  "drain_waits_for_unissued|pcache_msgs.m|s/^  FATAL: false;/  FATAL: true;/;s/wb\[w\]\.state != WbIssued end/wb[w].state = WbFree end/|deadlock"
  "pipe_ret_hazard|pcache_pipe.m|s/^  RET_HAZARD_STALL: true;/  RET_HAZARD_STALL: false;/|delivery misses a ret that was already accepted"
  "pipe_fill_before_copy|pcache_pipe.m|s/^  FILL_WAITS_FOR_COPY: true;/  FILL_WAITS_FOR_COPY: false;/|fill overwrites a line before its write-back copy"
  "pipe_no_alloc_bypass|pcache_pipe.m|s/^  BYPASS_ALLOC_PAGE: true;/  BYPASS_ALLOC_PAGE: false;/|registered tag match misses a cached page"
  "pipe_no_evict_bypass|pcache_pipe.m|s/^  BYPASS_EVICTED_LINE: true;/  BYPASS_EVICTED_LINE: false;/|registered tag match names a line of another page"
  "pipe_victim_twice|pcache_pipe.m|s/^  VICTIM_SKIPS_CLAIMED: true;/  VICTIM_SKIPS_CLAIMED: false;/|victim taken in the cycle before is chosen again"
)

# name, model, sed expression for another size (none for the size in the file)
runs=(
  "pcache_msgs|pcache_msgs.m|"
  "pcache_msgs_fatal|pcache_msgs.m|s/^  FATAL: false;/  FATAL: true;/"
  "pcache_pipe|pcache_pipe.m|"
  "pcache_pipe_flush|pcache_pipe.m|s/^  LINES: 2;/  LINES: 1;/;s/^  MSHRS: 2;/  MSHRS: 1;/;s/^  PAGES: 3;/  PAGES: 2;/;s/^  FLUSH_DROP: false;/  FLUSH_DROP: true;/"
)

for entry in "${runs[@]}"; do
  IFS='|' read -r model file expr <<< "$entry"
  sed "$expr" "$here/$file" > "$out/$model.m"
  if [ -n "$expr" ] && cmp -s "$here/$file" "$out/$model.m"; then
    echo "FAIL $model: the size edit does not apply"
    status=1
    continue
  fi
  if ! build "$model" "$out/$model.m"; then
    echo "FAIL $model: does not build (see $out/$model.gen.log)"
    status=1
    continue
  fi
  timeout "$limit" "$out/$model" > "$out/$model.log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$model.log"; then
    echo "PASS $model: $(grep -E '^\s+[0-9]+ states' "$out/$model.log" | tr -s ' \t' ' ')"
  elif [ "$rc" -eq 124 ]; then
    echo "FAIL $model: not finished within $limit s"
    status=1
  else
    echo "FAIL $model: see $out/$model.log"
    status=1
  fi
done

for entry in "${faults[@]}"; do
  IFS='|' read -r name model expr message <<< "$entry"
  sed "$expr" "$here/$model" > "$out/fault_$name.m"
  if cmp -s "$here/$model" "$out/fault_$name.m"; then
    echo "FAIL fault $name: the edit does not apply"
    status=1
    continue
  fi
  if ! build "fault_$name" "$out/fault_$name.m"; then
    echo "FAIL fault $name: does not build"
    status=1
    continue
  fi
  timeout "$limit" "$out/fault_$name" > "$out/fault_$name.log" 2>&1
  if grep -q "$message" "$out/fault_$name.log"; then
    echo "PASS fault $name: found"
  else
    echo "FAIL fault $name: not found"
    status=1
  fi
done

exit $status
