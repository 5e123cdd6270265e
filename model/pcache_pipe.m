-- page cache pipeline, one rule firing per clock cycle

-- cut down to finish within five minutes, see the protocol models manual
const
  LINES: 2;
  MSHRS: 2;
  PAGES: 3;
  WBS: 2;
  WAITERS: 2;
  -- requests in flight from lookup to ret, and deliveries the lanes hold before their ret
  REQUESTS: 2;
  LANES_DEPTH: 2;
  OUT_DEPTH: 2;
  COPY_DEPTH: 2;
  DIST_BEATS: 1;
  -- job slots, slot 0 holding the older job
  JOB_SLOTS: 1;
  -- what the younger job may hold while the older one samples or groups
  YOUNG_MSHRS: 1;
  YOUNG_LINES: 1;
  -- pages and requests in flight of the older slot, fewer than the younger's to save states
  OLDER_PAGES: 3;
  OLDER_REQUESTS: 2;
  -- set to true to leave the older slot idle, so the younger runs alone without caps
  OLDER_IDLE: false;
  -- misses and capped hits of a slot that wait, before they return to the tag match
  PARK_DEPTH: 2;
  -- set to false to keep every bus channel ready
  BUS_BACKPRESSURE: true;
  -- set to false to leave flush and drop out of the environment
  FLUSH_DROP: false;
  -- set to false to let a delivery read a line whose accepted ret has not been written yet
  RET_HAZARD_STALL: true;
  -- set to false to let a fill be issued before the victim's copy has been read
  FILL_WAITS_FOR_COPY: true;
  -- set to false to let a request matched against the tags before an allocation miss the page allocated
  BYPASS_ALLOC_PAGE: true;
  -- set to false to let a request matched against the tags before an allocation keep the evicted line
  BYPASS_EVICTED_LINE: true;
  -- set to false to let the victim choice see lines taken in the cycle it is made
  VICTIM_SKIPS_CLAIMED: true;

type
  slot_t: 0..JOB_SLOTS-1;
  page_t: 0..PAGES-1;
  line_t: 0..LINES-1;
  mshr_t: 0..MSHRS-1;
  wb_t: 0..WBS-1;
  waiter_t: 0..WAITERS-1;
  beat_t: 0..DIST_BEATS-1;
  pin_t: 0..REQUESTS;
  line_set_t: array [line_t] of boolean;
  kind_t: enum { Coord, Dist };

  line_rec: record
    valid: boolean;
    filling: boolean;
    dirty: boolean;
    copying: boolean;
    pin: pin_t;
    slot: slot_t;
    page: page_t;
  end;

  -- what the banks of a line hold, written by fills and rets only
  bank_rec: record
    coord_slot: slot_t;
    coord_page: page_t;
    dist_slot: array [beat_t] of slot_t;
    dist_page: array [beat_t] of page_t;
    dist_fresh: array [beat_t] of boolean;
  end;

  mshr_rec: record
    busy: boolean;
    slot: slot_t;
    line: line_t;
    page: page_t;
    need: array [kind_t] of boolean;
    done: array [kind_t] of boolean;
    dist_beat: beat_t;
    wait_wb: array [wb_t] of boolean;
  end;

  waiter_rec: record
    valid: boolean;
    ready: boolean;
    slot: slot_t;
    line: line_t;
  end;

  -- a request between lookup and ret, with the slot it was made by
  entry_rec: record
    valid: boolean;
    slot: slot_t;
    line: line_t;
  end;

  -- a request before its tag match
  request_rec: record
    valid: boolean;
    page: page_t;
  end;

  fill_rec: record
    valid: boolean;
    mshr: mshr_t;
    kind: kind_t;
    slot: slot_t;
    page: page_t;
    fresh: boolean;
  end;

  issue_rec: record
    valid: boolean;
    mshr: mshr_t;
    kind: kind_t;
  end;

  ret_rec: record
    valid: boolean;
    slot: slot_t;
    line: line_t;
    write: boolean;
  end;

  copy_rec: record
    valid: boolean;
    id: wb_t;
    line: line_t;
  end;

  wbbuf_rec: record
    valid: boolean;
    id: wb_t;
    slot: slot_t;
    page: page_t;
    fresh: boolean;
    aw_loaded: boolean;
    aw_accepted: boolean;
    beat: beat_t;
  end;

  wb_rec: record
    valid: boolean;
    slot: slot_t;
    page: page_t;
    wait_wb: array [wb_t] of boolean;
  end;

  rd_bus_rec: record
    busy: boolean;
    slot: slot_t;
    page: page_t;
    left: 0..DIST_BEATS;
  end;

  wr_bus_state_t: enum { WrIdle, WrAddr, WrDone };

  wr_bus_rec: record
    state: wr_bus_state_t;
    slot: slot_t;
    page: page_t;
    fresh: boolean;
  end;

  -- page p of slot s is request s * PAGES + p, and the last value is no request
  req_t: 0..JOB_SLOTS * PAGES;
  ret_in_t: enum { RetNone, RetClean, RetWrite };
  other_t: enum { OtherNone, OtherRsp0, OtherRsp1, OtherFlush, OtherDrop };
  beat_in_t: 0..2 * MSHRS;

var
  line: array [line_t] of line_rec;
  bank: array [line_t] of bank_rec;
  mshr: array [mshr_t] of mshr_rec;
  waiter: array [waiter_t] of waiter_rec;
  -- the request FIFO of each slot, and the slot's parked requests in the order they parked
  req_q: array [slot_t] of request_rec;
  park: array [slot_t] of array [0..PARK_DEPTH-1] of request_rec;
  -- action stage: the request with its registered tag match
  act_q: entry_rec;
  act_found: boolean;
  act_page: page_t;
  -- victim chosen a cycle ahead, and the line after the last one allocated
  victim_q: entry_rec;
  victim_next: line_t;
  hit_q: array [slot_t] of entry_rec;
  d0: entry_rec;
  out_q: array [0..OUT_DEPTH-1] of entry_rec;
  lanes: array [0..LANES_DEPTH-1] of entry_rec;
  ret_q: ret_rec;
  fill_q: fill_rec;
  i0: issue_rec;
  i1: issue_rec;
  copy_q: array [0..COPY_DEPTH-1] of copy_rec;
  c1: copy_rec;
  c1_fresh: boolean;
  wbbuf: wbbuf_rec;
  wb: array [wb_t] of wb_rec;
  flushing: array [slot_t] of boolean;
  -- flush line chosen a cycle ahead
  flush_next: entry_rec;
  rd_bus: array [mshr_t] of array [kind_t] of rd_bus_rec;
  wr_bus: array [wb_t] of wr_bus_rec;
  dram_fresh: array [slot_t] of array [page_t] of boolean;
  lost: array [slot_t] of array [page_t] of boolean;

-- a page is found by its slot and its page number
function holds(l: line_t; s: slot_t; p: page_t): boolean;
begin
  return line[l].valid & line[l].slot = s & line[l].page = p;
end;

function cached(s: slot_t; p: page_t): boolean;
begin
  return exists l: line_t do holds(l, s, p) end;
end;

function line_of(s: slot_t; p: page_t): line_t;
begin
  for l: line_t do
    if holds(l, s, p) then
      return l;
    end;
  end;
  error "line_of called for a page that is not cached";
end;

-- caps of the younger slot
function capped(s: slot_t): boolean;
begin
  return s != 0 & !OLDER_IDLE;
end;

function lines_held(s: slot_t): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: line_t do
    if line[l].valid & line[l].slot = s & (line[l].filling | line[l].pin > 0) then
      n := n + 1;
    end;
  end;
  return n;
end;

function mshrs_held(s: slot_t): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].busy & mshr[m].slot = s then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a hit that pins a line its slot does not hold yet takes one more line of the slot
function may_pin(s: slot_t; l: line_t): boolean;
begin
  return !capped(s) | line[l].pin > 0 | line[l].filling | lines_held(s) < YOUNG_LINES;
end;

function may_miss(s: slot_t): boolean;
begin
  return !capped(s) | (mshrs_held(s) < YOUNG_MSHRS & lines_held(s) < YOUNG_LINES);
end;

function park_count(s: slot_t): 0..PARK_DEPTH;
var n: 0..PARK_DEPTH;
begin
  n := 0;
  for i: 0..PARK_DEPTH-1 do
    if park[s][i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- requests of slot s from its FIFO to its ret
function outstanding(s: slot_t): 0..2 * REQUESTS + PARK_DEPTH + 2;
var n: 0..2 * REQUESTS + PARK_DEPTH + 2;
begin
  n := park_count(s);
  for l: line_t do
    if line[l].valid & line[l].slot = s then
      n := n + line[l].pin;
    end;
  end;
  if req_q[s].valid then
    n := n + 1;
  end;
  if act_q.valid & act_q.slot = s then
    n := n + 1;
  end;
  return n;
end;

function slot_quiet(s: slot_t): boolean;
begin
  return (forall l: line_t do !(line[l].valid & line[l].slot = s & line[l].pin > 0) end)
    & (forall m: mshr_t do !(mshr[m].busy & mshr[m].slot = s) end)
    & outstanding(s) = 0;
end;

function replaceable(l: line_t): boolean;
begin
  return !line[l].filling & line[l].pin = 0 & !line[l].copying;
end;

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_t do !mshr[m].busy end;
end;

function free_waiter_exists(): boolean;
begin
  return exists w: waiter_t do !waiter[w].valid end;
end;

function free_wb_exists(): boolean;
begin
  return exists w: wb_t do !wb[w].valid end;
end;

-- a parked request comes back once its slot might hit, join or allocate
function replay_ok(s: slot_t): boolean;
begin
  return (!hit_q[s].valid & (!capped(s) | lines_held(s) < YOUNG_LINES)) | free_waiter_exists();
end;

function copy_count(): 0..COPY_DEPTH;
var n: 0..COPY_DEPTH;
begin
  n := 0;
  for i: 0..COPY_DEPTH-1 do
    if copy_q[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function out_count(): 0..OUT_DEPTH;
var n: 0..OUT_DEPTH;
begin
  n := 0;
  for i: 0..OUT_DEPTH-1 do
    if out_q[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function lanes_count(): 0..LANES_DEPTH;
var n: 0..LANES_DEPTH;
begin
  n := 0;
  for i: 0..LANES_DEPTH-1 do
    if lanes[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function beat_ok(b: beat_in_t): boolean;
begin
  if b = 0 then
    return true;
  end;
  return rd_bus[(b - 1) / 2][((b - 1) % 2 = 0) ? Coord : Dist].busy;
end;

function rsp_ok(o: other_t): boolean;
begin
  if o = OtherRsp0 then
    return wr_bus[0].state = WrDone;
  end;
  if o = OtherRsp1 then
    return WBS > 1 & wr_bus[WBS - 1].state = WrDone;
  end;
  return true;
end;

-- victim choice: invalid, then clean, then dirty, each in turn from the line after the last allocated
function victim_tier(l: line_t; claimed: line_set_t; tier: 0..2): boolean;
begin
  if !replaceable(l) | claimed[l] then
    return false;
  end;
  if tier = 0 then
    return !line[l].valid;
  elsif tier = 1 then
    return !line[l].dirty;
  end;
  return true;
end;

function victim_exists(claimed: line_set_t): boolean;
begin
  return exists l: line_t do victim_tier(l, claimed, 2) end;
end;

function pick_victim(start: line_t; claimed: line_set_t): line_t;
var l: line_t;
begin
  for tier: 0..2 do
    for i: 0..LINES-1 do
      l := (start + i) % LINES;
      if victim_tier(l, claimed, tier) then
        return l;
      end;
    end;
  end;
  error "no victim";
end;

function first_free_mshr(): mshr_t;
begin
  for m: mshr_t do
    if !mshr[m].busy then
      return m;
    end;
  end;
  error "no free MSHR";
end;

function first_free_waiter(): waiter_t;
begin
  for w: waiter_t do
    if !waiter[w].valid then
      return w;
    end;
  end;
  error "no free waiter";
end;

function first_free_wb(): wb_t;
begin
  for w: wb_t do
    if !wb[w].valid then
      return w;
    end;
  end;
  error "no free write-back entry";
end;

-- a dirty line that the flush of its own slot may write back
function is_flush_candidate(l: line_t): boolean;
begin
  return line[l].valid & line[l].dirty & !line[l].filling & !line[l].copying & flushing[line[l].slot];
end;

function flush_candidate_exists(s: slot_t): boolean;
begin
  return exists l: line_t do is_flush_candidate(l) & line[l].slot = s end;
end;

function any_flushing(): boolean;
begin
  return exists s: slot_t do flushing[s] end;
end;

function mshr_eligible(m: mshr_t; k: kind_t): boolean;
begin
  return mshr[m].busy & mshr[m].need[k]
    & !(FILL_WAITS_FOR_COPY & line[mshr[m].line].copying)
    & (forall w: wb_t do !mshr[m].wait_wb[w] end);
end;

procedure make_stale(s: slot_t; p: page_t; keep: line_t);
begin
  dram_fresh[s][p] := false;
  for l: line_t do
    for b: beat_t do
      if l != keep & !isundefined(bank[l].dist_page[b]) then
        if bank[l].dist_slot[b] = s & bank[l].dist_page[b] = p then
          bank[l].dist_fresh[b] := false;
        end;
      end;
    end;
  end;
  if c1.valid then
    if wb[c1.id].slot = s & wb[c1.id].page = p then
      c1_fresh := false;
    end;
  end;
  if wbbuf.valid & wbbuf.slot = s & wbbuf.page = p then
    wbbuf.fresh := false;
  end;
  for w: wb_t do
    if wr_bus[w].state != WrIdle & wr_bus[w].slot = s & wr_bus[w].page = p then
      wr_bus[w].fresh := false;
    end;
  end;
  if fill_q.valid & fill_q.slot = s & fill_q.page = p then
    fill_q.fresh := false;
  end;
end;

procedure clear_entry(var e: entry_rec);
begin
  e.valid := false;
  undefine e.slot;
  undefine e.line;
end;

procedure clear_request(var r: request_rec);
begin
  r.valid := false;
  undefine r.page;
end;

procedure clear_issue(var s: issue_rec);
begin
  s.valid := false;
  undefine s.mshr;
  undefine s.kind;
end;

procedure clear_copy(var s: copy_rec);
begin
  s.valid := false;
  undefine s.id;
  undefine s.line;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].busy := false;
  undefine mshr[m].slot;
  undefine mshr[m].line;
  undefine mshr[m].page;
  undefine mshr[m].dist_beat;
  for k: kind_t do
    mshr[m].need[k] := false;
    mshr[m].done[k] := false;
  end;
  for w: wb_t do
    mshr[m].wait_wb[w] := false;
  end;
end;

procedure clear_waiter(w: waiter_t);
begin
  waiter[w].valid := false;
  waiter[w].ready := false;
  undefine waiter[w].slot;
  undefine waiter[w].line;
end;

procedure clear_wb(w: wb_t);
begin
  wb[w].valid := false;
  undefine wb[w].slot;
  undefine wb[w].page;
  for o: wb_t do
    wb[w].wait_wb[o] := false;
  end;
end;

procedure clear_wbbuf();
begin
  wbbuf.valid := false;
  undefine wbbuf.id;
  undefine wbbuf.slot;
  undefine wbbuf.page;
  undefine wbbuf.fresh;
  wbbuf.aw_loaded := false;
  wbbuf.aw_accepted := false;
  undefine wbbuf.beat;
end;

procedure clear_fill();
begin
  fill_q.valid := false;
  undefine fill_q.mshr;
  undefine fill_q.kind;
  undefine fill_q.slot;
  undefine fill_q.page;
  undefine fill_q.fresh;
end;

procedure clear_ret();
begin
  ret_q.valid := false;
  undefine ret_q.slot;
  undefine ret_q.line;
  undefine ret_q.write;
end;

-- the write-back belongs to slot s of the record it copies, whichever slot's miss evicted the line
procedure wb_alloc(w: wb_t; l: line_t; s: slot_t; p: page_t; freed: wb_t; freeing: boolean);
var tail: 0..COPY_DEPTH;
begin
  wb[w].valid := true;
  wb[w].slot := s;
  wb[w].page := p;
  for o: wb_t do
    wb[w].wait_wb[o] := o != w & wb[o].valid & wb[o].slot = s & wb[o].page = p & !(freeing & o = freed);
  end;
  tail := copy_count();
  assert tail < COPY_DEPTH "copy queue overflow";
  copy_q[tail].valid := true;
  copy_q[tail].id := w;
  copy_q[tail].line := l;
  line[l].copying := true;
end;

startstate "reset"
begin
  for l: line_t do
    line[l].valid := false;
    line[l].filling := false;
    line[l].dirty := false;
    line[l].copying := false;
    line[l].pin := 0;
    undefine line[l].slot;
    undefine line[l].page;
    undefine bank[l];
  end;
  for m: mshr_t do
    clear_mshr(m);
    for k: kind_t do
      rd_bus[m][k].busy := false;
      undefine rd_bus[m][k].slot;
      undefine rd_bus[m][k].page;
      rd_bus[m][k].left := 0;
    end;
  end;
  for w: waiter_t do
    clear_waiter(w);
  end;
  for s: slot_t do
    clear_request(req_q[s]);
    for i: 0..PARK_DEPTH-1 do
      clear_request(park[s][i]);
    end;
    clear_entry(hit_q[s]);
    flushing[s] := false;
    for p: page_t do
      dram_fresh[s][p] := true;
      lost[s][p] := false;
    end;
  end;
  clear_entry(act_q);
  undefine act_found;
  undefine act_page;
  clear_entry(victim_q);
  victim_next := 0;
  clear_entry(d0);
  for i: 0..OUT_DEPTH-1 do
    clear_entry(out_q[i]);
  end;
  for i: 0..LANES_DEPTH-1 do
    clear_entry(lanes[i]);
  end;
  clear_ret();
  clear_fill();
  clear_issue(i0);
  clear_issue(i1);
  for i: 0..COPY_DEPTH-1 do
    clear_copy(copy_q[i]);
  end;
  clear_copy(c1);
  undefine c1_fresh;
  clear_wbbuf();
  for w: wb_t do
    clear_wb(w);
    wr_bus[w].state := WrIdle;
    undefine wr_bus[w].slot;
    undefine wr_bus[w].page;
    undefine wr_bus[w].fresh;
  end;
  clear_entry(flush_next);
end;

-- one clock cycle. Every decision reads the registers as they were at the start of the cycle, and the
-- updates are applied together afterwards, the way the flops take them at the edge.
ruleset req_in: req_t; ret_in: ret_in_t; bus_ready: boolean; beat_in: beat_in_t; other: other_t;
    target: slot_t do
  rule "cycle"
    -- the environment: a drop only between the phases of its slot, and a ret only for a delivery the lanes hold
    (other = OtherFlush | other = OtherDrop | target = 0)
    & !(other = OtherDrop & !slot_quiet(target))
    & !(ret_in != RetNone & lanes_count() = 0)
    & !(req_in < JOB_SLOTS * PAGES & outstanding(req_in / PAGES) >= REQUESTS)
    & !(req_in < JOB_SLOTS * PAGES & req_in / PAGES = 0
      & (OLDER_IDLE | req_in % PAGES >= OLDER_PAGES | outstanding(0) >= OLDER_REQUESTS))
    & !(OLDER_IDLE & (other = OtherFlush | other = OtherDrop) & target = 0)
    & beat_ok(beat_in)
    & (BUS_BACKPRESSURE | bus_ready)
    & (FLUSH_DROP | (other != OtherFlush & other != OtherDrop))
    & !(other = OtherDrop & req_in < JOB_SLOTS * PAGES & req_in / PAGES = target)
    & rsp_ok(other)
  ==>
  var
    -- decisions taken from the registers of this cycle
    fill_write: boolean;
    fill_line: line_t;
    fill_complete: boolean;
    ret_apply: boolean;
    ret_write: boolean;
    ret_line: line_t;
    look: boolean;
    look_slot: slot_t;
    look_line: line_t;
    look_hit: boolean;
    look_join: boolean;
    look_miss: boolean;
    look_done: boolean;
    look_park: boolean;
    victim: line_t;
    victim_dirty: boolean;
    new_mshr: mshr_t;
    new_waiter: waiter_t;
    new_wb: wb_t;
    copy_read: boolean;
    copy_line: line_t;
    dlv_pop: boolean;
    sel_hit: boolean;
    sel_held: boolean;
    sel_slot: slot_t;
    sel_waiter: boolean;
    sel_w: waiter_t;
    sel_line: line_t;
    dread: boolean;
    credit: 0..OUT_DEPTH + 1;
    rd_take: boolean;
    i1_load: boolean;
    i0_load: boolean;
    i0_m: mshr_t;
    i0_k: kind_t;
    aw_take: boolean;
    w_take: boolean;
    aw_load: boolean;
    flush_alloc: boolean;
    flush_line: line_t;
    rsp_free: boolean;
    rsp_id: wb_t;
    load: boolean;
    load_parked: boolean;
    load_slot: slot_t;
    load_page: page_t;
    load_found: boolean;
    load_line: line_t;
    claimed: line_set_t;
    start: line_t;
    next_valid: boolean;
    next_victim: line_t;
    bypass_issue: boolean;
    victim_keep: boolean;
    next_flush_valid: boolean;
    next_flush_line: line_t;
    m: mshr_t;
    k: kind_t;
    n: 0..LANES_DEPTH;
    tail: 0..PARK_DEPTH;
  begin
    -- write response
    rsp_free := other = OtherRsp0 | other = OtherRsp1;
    if rsp_free then
      rsp_id := (other = OtherRsp0) ? 0 : 1;
      if !wb[rsp_id].valid then
        error "write response for a free write-back entry";
      end;
    else
      rsp_id := 0;
    end;

    -- fill stage
    fill_write := fill_q.valid;
    fill_complete := false;
    undefine fill_line;
    if fill_write then
      m := fill_q.mshr;
      if !mshr[m].busy then
        error "fill beat for a free MSHR";
      end;
      if mshr[m].slot != fill_q.slot then
        error "fill beat for an MSHR of the other slot";
      end;
      fill_line := mshr[m].line;
      if line[fill_line].copying then
        error "fill overwrites a line before its write-back copy";
      end;
      if fill_q.kind = Coord then
        fill_complete := mshr[m].done[Dist];
      else
        fill_complete := mshr[m].done[Coord] & mshr[m].dist_beat = DIST_BEATS - 1;
      end;
    end;

    -- ret stage, stalled by a distance fill beat on the same write port
    ret_apply := ret_q.valid & !(fill_write & fill_q.kind = Dist);
    ret_write := ret_apply & ret_q.write;
    if ret_q.valid then
      ret_line := ret_q.line;
    else
      undefine ret_line;
    end;

    -- action stage, on the tag match registered a cycle before
    look := act_q.valid;
    look_hit := false;
    look_join := false;
    look_miss := false;
    look_done := false;
    look_park := false;
    undefine look_slot;
    undefine look_line;
    undefine victim;
    victim_dirty := false;
    undefine new_mshr;
    undefine new_waiter;
    undefine new_wb;
    if look then
      look_slot := act_q.slot;
      if act_found then
        look_line := act_q.line;
        if !holds(look_line, look_slot, act_page) then
          error "registered tag match names a line of another page";
        end;
        if !line[look_line].filling then
          look_hit := true;
          look_done := !hit_q[look_slot].valid & may_pin(look_slot, look_line);
        else
          look_join := true;
          look_done := free_waiter_exists();
          if look_done then
            new_waiter := first_free_waiter();
          end;
        end;
      else
        if cached(look_slot, act_page) then
          error "registered tag match misses a cached page";
        end;
        look_miss := true;
        if free_mshr_exists() & free_waiter_exists() & victim_q.valid & may_miss(look_slot) then
          victim := victim_q.line;
          if !replaceable(victim) then
            error "victim taken in the cycle before is chosen again";
          end;
          victim_dirty := line[victim].valid & line[victim].dirty;
          look_done := !victim_dirty | (free_wb_exists() & copy_count() < COPY_DEPTH & !any_flushing());
          if look_done then
            new_mshr := first_free_mshr();
            new_waiter := first_free_waiter();
            if victim_dirty then
              new_wb := first_free_wb();
            end;
          end;
        end;
      end;

      -- With two slots a request that cannot go on waits in its own slot's park and comes back
      -- through the tag match later, so the shared action stage never waits for one slot.
      look_park := JOB_SLOTS > 1 & !look_done & park_count(look_slot) < PARK_DEPTH;
      if JOB_SLOTS > 1 & !look_done & !look_park then
        error "a request that cannot proceed holds the shared action stage";
      end;
    end;

    -- Tag match of the next request, against the table before this cycle's allocation. The older
    -- slot goes first, and a slot with parked requests sends them before its FIFO.
    load := false;
    load_parked := false;
    undefine load_slot;
    undefine load_page;
    if !act_q.valid | look_done | look_park then
      for s: slot_t do
        if !load then
          if park_count(s) > 0 then
            if replay_ok(s) then
              load := true;
              load_parked := true;
              load_slot := s;
              load_page := park[s][0].page;
            end;
          elsif req_q[s].valid then
            load := true;
            load_slot := s;
            load_page := req_q[s].page;
          end;
        end;
      end;
    end;
    load_found := false;
    undefine load_line;
    if load then
      if cached(load_slot, load_page) then
        load_found := true;
        load_line := line_of(load_slot, load_page);
      end;
      if look_done & look_miss then
        if BYPASS_ALLOC_PAGE & load_slot = look_slot & load_page = act_page then
          load_found := true;
          load_line := victim;
        elsif BYPASS_EVICTED_LINE & load_found then
          if load_line = victim then
            load_found := false;
            undefine load_line;
          end;
        end;
      end;
    end;

    -- flush scan; a miss takes no dirty victim while a flush of either slot runs
    flush_alloc := flush_next.valid & free_wb_exists() & copy_count() < COPY_DEPTH;
    if flush_alloc then
      flush_alloc := is_flush_candidate(flush_next.line);
    end;
    if flush_alloc then
      flush_line := flush_next.line;
      new_wb := first_free_wb();
    else
      undefine flush_line;
    end;
    next_flush_valid := false;
    undefine next_flush_line;
    -- a slot whose flush starts in this cycle takes part in the choice
    for l: line_t do
      if !next_flush_valid & line[l].valid & line[l].dirty & !line[l].filling & !line[l].copying
          & (flushing[line[l].slot] | (other = OtherFlush & target = line[l].slot))
          & !(flush_next.valid & l = flush_next.line) then
        next_flush_valid := true;
        next_flush_line := l;
      end;
    end;

    -- The victim is kept until a miss takes it or a hit, join or flush claims its line. The next
    -- one is searched among the other lines, leaving out the line of a hit or join in the action
    -- stage and every line a running flush may take.
    for l: line_t do
      claimed[l] := VICTIM_SKIPS_CLAIMED
        & ((victim_q.valid & l = victim_q.line) | (act_q.valid & act_found & l = act_q.line)
          | is_flush_candidate(l));
    end;
    victim_keep := victim_q.valid & !(look_done & look_miss)
      & !(act_q.valid & act_found & act_q.line = victim_q.line)
      & !is_flush_candidate(victim_q.line);
    start := victim_next;
    next_valid := victim_exists(claimed);
    if next_valid then
      next_victim := pick_victim(start, claimed);
    else
      undefine next_victim;
    end;

    -- copy read has the read port first
    copy_read := copy_q[0].valid & !wbbuf.valid & !c1.valid;
    if copy_read then
      copy_line := copy_q[0].line;
    else
      undefine copy_line;
    end;

    -- delivery choice and read
    dlv_pop := out_q[0].valid & lanes_count() < LANES_DEPTH;
    credit := OUT_DEPTH - out_count() - (d0.valid ? 1 : 0) + (dlv_pop ? 1 : 0);
    sel_hit := false;
    sel_held := false;
    sel_waiter := false;
    undefine sel_slot;
    undefine sel_w;
    undefine sel_line;
    -- The older slot goes first, its hit before its waiters. A hit held back by a ret of its line
    -- hands its turn to no other request.
    if !copy_read & credit > 0 then
      for s: slot_t do
        if !sel_hit & !sel_held & !sel_waiter then
          if hit_q[s].valid then
            if RET_HAZARD_STALL & ret_q.valid & ret_q.write & ret_line = hit_q[s].line then
              sel_held := true;
            else
              sel_hit := true;
              sel_slot := s;
              sel_line := hit_q[s].line;
            end;
          else
            for w: waiter_t do
              if !sel_waiter & waiter[w].valid & waiter[w].ready & waiter[w].slot = s
                  & !(RET_HAZARD_STALL & ret_q.valid & ret_q.write & ret_line = waiter[w].line) then
                sel_waiter := true;
                sel_slot := s;
                sel_w := w;
                sel_line := waiter[w].line;
              end;
            end;
          end;
        end;
      end;
    end;
    dread := sel_hit | sel_waiter;
    if dread then
      if ret_q.valid & ret_q.write & ret_line = sel_line then
        error "delivery misses a ret that was already accepted";
      end;
      if line[sel_line].slot != sel_slot then
        error "delivery reads a line of the other slot";
      end;
      if bank[sel_line].coord_slot != sel_slot | line[sel_line].page != bank[sel_line].coord_page then
        error "delivery reads another page's coordinates";
      end;
      for b: beat_t do
        if bank[sel_line].dist_slot[b] != sel_slot then
          error "delivery reads the other slot's distance record";
        end;
        if bank[sel_line].dist_page[b] != line[sel_line].page then
          error "delivery reads another page's distance record";
        end;
        if !lost[sel_slot][line[sel_line].page] & !bank[sel_line].dist_fresh[b] then
          error "delivery reads a stale distance record";
        end;
      end;
    end;

    -- read issue
    rd_take := i1.valid & bus_ready;
    i1_load := i0.valid & (!i1.valid | rd_take);
    i0_load := false;
    undefine i0_m;
    undefine i0_k;
    if !i0.valid | i1_load then
      for mm: mshr_t do
        for kk: kind_t do
          if !i0_load & mshr_eligible(mm, kk) then
            i0_load := true;
            i0_m := mm;
            i0_k := kk;
          end;
        end;
      end;
    end;
    -- a new miss with nothing to wait for goes straight to the first issue stage when no other is eligible
    bypass_issue := (!i0.valid | i1_load) & !i0_load & look_done & look_miss
      & !(FILL_WAITS_FOR_COPY & victim_dirty)
      & (forall w: wb_t do !(wb[w].valid & wb[w].slot = look_slot & wb[w].page = act_page) end);

    -- write-back address and data
    aw_take := wbbuf.aw_loaded & !wbbuf.aw_accepted & bus_ready;
    w_take := wbbuf.valid & wbbuf.aw_accepted & bus_ready;
    aw_load := wbbuf.valid & !wbbuf.aw_loaded & (forall o: wb_t do !wb[wbbuf.id].wait_wb[o] end);

    -- apply
    -- bus side of this cycle
    if rd_take then
      if rd_bus[i1.mshr][i1.kind].busy then
        error "read ID reused while its burst is outstanding";
      end;
      rd_bus[i1.mshr][i1.kind].busy := true;
      rd_bus[i1.mshr][i1.kind].slot := mshr[i1.mshr].slot;
      rd_bus[i1.mshr][i1.kind].page := mshr[i1.mshr].page;
      rd_bus[i1.mshr][i1.kind].left := (i1.kind = Coord) ? 1 : DIST_BEATS;
    end;
    if aw_take then
      wr_bus[wbbuf.id].state := WrAddr;
      wr_bus[wbbuf.id].slot := wbbuf.slot;
      wr_bus[wbbuf.id].page := wbbuf.page;
      wr_bus[wbbuf.id].fresh := wbbuf.fresh;
    end;

    -- fill write
    if fill_write then
      m := fill_q.mshr;
      if fill_q.kind = Coord then
        bank[fill_line].coord_slot := fill_q.slot;
        bank[fill_line].coord_page := fill_q.page;
        mshr[m].done[Coord] := true;
      else
        bank[fill_line].dist_slot[mshr[m].dist_beat] := fill_q.slot;
        bank[fill_line].dist_page[mshr[m].dist_beat] := fill_q.page;
        bank[fill_line].dist_fresh[mshr[m].dist_beat] := fill_q.fresh;
        if mshr[m].dist_beat = DIST_BEATS - 1 then
          mshr[m].done[Dist] := true;
        else
          mshr[m].dist_beat := mshr[m].dist_beat + 1;
        end;
      end;
      if fill_complete then
        line[fill_line].filling := false;
        for w: waiter_t do
          if waiter[w].valid & waiter[w].line = fill_line then
            waiter[w].ready := true;
          end;
        end;
        clear_mshr(m);
      end;
    end;

    -- ret
    if ret_apply then
      if line[ret_q.line].pin = 0 | !line[ret_q.line].valid then
        error "ret for a line that is not pinned";
      end;
      if line[ret_q.line].slot != ret_q.slot then
        error "ret for a line of the other slot";
      end;
      line[ret_q.line].pin := line[ret_q.line].pin - 1;
      if ret_write then
        line[ret_q.line].dirty := true;
        for b: beat_t do
          bank[ret_q.line].dist_slot[b] := ret_q.slot;
          bank[ret_q.line].dist_page[b] := line[ret_q.line].page;
          bank[ret_q.line].dist_fresh[b] := true;
        end;
        lost[ret_q.slot][line[ret_q.line].page] := false;
        make_stale(ret_q.slot, line[ret_q.line].page, ret_q.line);
      end;
      clear_ret();
    end;

    -- lookup
    if look_done then
      if look_hit then
        line[look_line].pin := line[look_line].pin + 1;
        hit_q[look_slot].valid := true;
        hit_q[look_slot].slot := look_slot;
        hit_q[look_slot].line := look_line;
      elsif look_join then
        line[look_line].pin := line[look_line].pin + 1;
        waiter[new_waiter].valid := true;
        waiter[new_waiter].ready := fill_complete & fill_line = look_line;
        waiter[new_waiter].slot := look_slot;
        waiter[new_waiter].line := look_line;
      else
        if victim_dirty then
          wb_alloc(new_wb, victim, line[victim].slot, line[victim].page, rsp_id, rsp_free);
        end;
        mshr[new_mshr].busy := true;
        mshr[new_mshr].slot := look_slot;
        mshr[new_mshr].line := victim;
        mshr[new_mshr].page := act_page;
        mshr[new_mshr].need[Coord] := !bypass_issue;
        mshr[new_mshr].need[Dist] := true;
        mshr[new_mshr].done[Coord] := false;
        mshr[new_mshr].done[Dist] := false;
        mshr[new_mshr].dist_beat := 0;
        for w: wb_t do
          mshr[new_mshr].wait_wb[w] := wb[w].valid & wb[w].slot = look_slot & wb[w].page = act_page
            & !(rsp_free & rsp_id = w);
        end;
        line[victim].valid := true;
        line[victim].filling := true;
        line[victim].dirty := false;
        line[victim].slot := look_slot;
        line[victim].page := act_page;
        line[victim].pin := 1;
        waiter[new_waiter].valid := true;
        waiter[new_waiter].ready := false;
        waiter[new_waiter].slot := look_slot;
        waiter[new_waiter].line := victim;
      end;
    end;

    -- park, then the request matched in this cycle
    if look_park then
      tail := park_count(look_slot);
      if load_parked & load_slot = look_slot then
        tail := tail - 1;
      end;
    end;
    if load_parked then
      for i: 0..PARK_DEPTH-1 do
        if i + 1 < PARK_DEPTH then
          park[load_slot][i] := park[load_slot][i + 1];
        end;
      end;
      clear_request(park[load_slot][PARK_DEPTH - 1]);
    end;
    if look_park then
      park[look_slot][tail].valid := true;
      park[look_slot][tail].page := act_page;
    end;
    if load then
      act_q.valid := true;
      act_q.slot := load_slot;
      act_found := load_found;
      if load_found then
        act_q.line := load_line;
      else
        undefine act_q.line;
      end;
      act_page := load_page;
      if !load_parked then
        clear_request(req_q[load_slot]);
      end;
    elsif look_done | look_park then
      clear_entry(act_q);
      undefine act_found;
      undefine act_page;
    end;
    if !victim_keep then
      victim_q.valid := next_valid;
      if next_valid then
        victim_q.line := next_victim;
      else
        undefine victim_q.line;
      end;
    end;
    if look_done & look_miss then
      victim_next := (victim + 1) % LINES;
    end;

    -- flush
    if flush_alloc then
      wb_alloc(new_wb, flush_line, line[flush_line].slot, line[flush_line].page, rsp_id, rsp_free);
      if !ret_write | ret_line != flush_line then
        line[flush_line].dirty := false;
      end;
    end;
    for s: slot_t do
      if flushing[s] & !flush_candidate_exists(s) then
        flushing[s] := false;
      end;
    end;

    -- write response frees its entry and every wait on it
    if rsp_free then
      for o: wb_t do
        wb[o].wait_wb[rsp_id] := false;
      end;
      for mm: mshr_t do
        mshr[mm].wait_wb[rsp_id] := false;
      end;
      clear_wb(rsp_id);
      -- the memory commits a write as it responds, in any order across IDs
      dram_fresh[wr_bus[rsp_id].slot][wr_bus[rsp_id].page] := wr_bus[rsp_id].fresh;
      wr_bus[rsp_id].state := WrIdle;
      undefine wr_bus[rsp_id].slot;
      undefine wr_bus[rsp_id].page;
      undefine wr_bus[rsp_id].fresh;
    end;

    -- delivery pipeline
    if dlv_pop then
      n := lanes_count();
      lanes[n] := out_q[0];
      for i: 0..OUT_DEPTH-1 do
        if i + 1 < OUT_DEPTH then
          out_q[i] := out_q[i + 1];
        end;
      end;
      clear_entry(out_q[OUT_DEPTH - 1]);
    end;
    if d0.valid then
      out_q[out_count()] := d0;
      clear_entry(d0);
    end;
    if dread then
      d0.valid := true;
      d0.slot := sel_slot;
      d0.line := sel_line;
      if sel_hit then
        clear_entry(hit_q[sel_slot]);
      else
        clear_waiter(sel_w);
      end;
    end;

    -- copy read and write-back buffer
    if c1.valid then
      wbbuf.valid := true;
      wbbuf.id := c1.id;
      wbbuf.slot := wb[c1.id].slot;
      wbbuf.page := wb[c1.id].page;
      wbbuf.fresh := c1_fresh;
      wbbuf.aw_loaded := false;
      wbbuf.aw_accepted := false;
      wbbuf.beat := 0;
      clear_copy(c1);
      undefine c1_fresh;
    end;
    if copy_read then
      line[copy_line].copying := false;
      c1 := copy_q[0];
      for b: beat_t do
        if bank[copy_line].dist_slot[b] != wb[copy_q[0].id].slot
            | bank[copy_line].dist_page[b] != wb[copy_q[0].id].page then
          error "write-back copies another page's record";
        end;
      end;
      -- the read samples the banks before a ret of this cycle lands
      c1_fresh := forall b: beat_t do bank[copy_line].dist_fresh[b] end;
      for i: 0..COPY_DEPTH-1 do
        if i + 1 < COPY_DEPTH then
          copy_q[i] := copy_q[i + 1];
        end;
      end;
      clear_copy(copy_q[COPY_DEPTH - 1]);
    end;
    if aw_take then
      wbbuf.aw_accepted := true;
    end;
    if aw_load then
      wbbuf.aw_loaded := true;
    end;
    if w_take then
      if wbbuf.beat = DIST_BEATS - 1 then
        wr_bus[wbbuf.id].state := WrDone;
        clear_wbbuf();
      else
        wbbuf.beat := wbbuf.beat + 1;
      end;
    end;

    -- read issue
    if rd_take then
      clear_issue(i1);
    end;
    if i1_load then
      i1 := i0;
      clear_issue(i0);
    end;
    if i0_load then
      i0.valid := true;
      i0.mshr := i0_m;
      i0.kind := i0_k;
      mshr[i0_m].need[i0_k] := false;
    elsif bypass_issue then
      i0.valid := true;
      i0.mshr := new_mshr;
      i0.kind := Coord;
    end;

    -- inputs of this cycle land in the stage registers
    clear_fill();
    if beat_in > 0 then
      m := (beat_in - 1) / 2;
      k := ((beat_in - 1) % 2 = 0) ? Coord : Dist;
      fill_q.valid := true;
      fill_q.mshr := m;
      fill_q.kind := k;
      fill_q.slot := rd_bus[m][k].slot;
      fill_q.page := rd_bus[m][k].page;
      fill_q.fresh := dram_fresh[rd_bus[m][k].slot][rd_bus[m][k].page];
      rd_bus[m][k].left := rd_bus[m][k].left - 1;
      if rd_bus[m][k].left = 0 then
        rd_bus[m][k].busy := false;
        undefine rd_bus[m][k].slot;
        undefine rd_bus[m][k].page;
      end;
    end;
    if ret_in != RetNone & !ret_q.valid then
      ret_q.valid := true;
      ret_q.slot := lanes[0].slot;
      ret_q.line := lanes[0].line;
      ret_q.write := ret_in = RetWrite;
      for i: 0..LANES_DEPTH-1 do
        if i + 1 < LANES_DEPTH then
          lanes[i] := lanes[i + 1];
        end;
      end;
      clear_entry(lanes[LANES_DEPTH - 1]);
    end;
    if req_in < JOB_SLOTS * PAGES then
      if !req_q[req_in / PAGES].valid then
        req_q[req_in / PAGES].valid := true;
        req_q[req_in / PAGES].page := req_in % PAGES;
      end;
    end;
    if other = OtherFlush then
      flushing[target] := true;
    end;
    -- the registered choice only matters while a flush runs
    if any_flushing() & next_flush_valid then
      flush_next.valid := true;
      flush_next.line := next_flush_line;
    else
      clear_entry(flush_next);
    end;
    if other = OtherDrop then
      for l: line_t do
        if line[l].valid & line[l].slot = target & !line[l].filling then
          if line[l].dirty then
            lost[target][line[l].page] := true;
          end;
          line[l].valid := false;
          line[l].dirty := false;
          undefine line[l].slot;
          undefine line[l].page;
        end;
      end;
    end;
  end;
end;

function references(l: line_t): 0..3 * REQUESTS * JOB_SLOTS + 4;
var n: 0..3 * REQUESTS * JOB_SLOTS + 4;
begin
  n := 0;
  for s: slot_t do
    if hit_q[s].valid & hit_q[s].line = l then
      n := n + 1;
    end;
  end;
  if d0.valid & d0.line = l then
    n := n + 1;
  end;
  for w: waiter_t do
    if waiter[w].valid & waiter[w].line = l then
      n := n + 1;
    end;
  end;
  for i: 0..OUT_DEPTH-1 do
    if out_q[i].valid & out_q[i].line = l then
      n := n + 1;
    end;
  end;
  for i: 0..LANES_DEPTH-1 do
    if lanes[i].valid & lanes[i].line = l then
      n := n + 1;
    end;
  end;
  if ret_q.valid & ret_q.line = l then
    n := n + 1;
  end;
  return n;
end;

function owned(e: entry_rec): boolean;
begin
  return !e.valid | (line[e.line].valid & line[e.line].slot = e.slot);
end;

invariant "a page is held by at most one line"
  forall a: line_t do forall b: line_t do
    (a != b & line[a].valid & line[b].valid) -> !(line[a].slot = line[b].slot & line[a].page = line[b].page)
  end end;

invariant "pin count equals the requests holding the line"
  forall l: line_t do line[l].pin = references(l) end;

invariant "a filling line has one MSHR, of its own slot"
  forall l: line_t do
    line[l].filling = (exists m: mshr_t do mshr[m].busy & mshr[m].line = l end)
    & forall m: mshr_t do (mshr[m].busy & mshr[m].line = l) -> mshr[m].slot = line[l].slot end
  end;

invariant "a request holds a line of its own slot"
  (forall s: slot_t do owned(hit_q[s]) & (hit_q[s].valid -> hit_q[s].slot = s) end)
  & owned(d0)
  & (forall i: 0..OUT_DEPTH-1 do owned(out_q[i]) end)
  & (forall i: 0..LANES_DEPTH-1 do owned(lanes[i]) end)
  & (forall w: waiter_t do waiter[w].valid -> (line[waiter[w].line].valid & line[waiter[w].line].slot = waiter[w].slot) end);

invariant "the younger slot keeps within its MSHRs"
  forall s: slot_t do capped(s) -> mshrs_held(s) <= YOUNG_MSHRS end;

invariant "the younger slot keeps within its lines"
  forall s: slot_t do capped(s) -> lines_held(s) <= YOUNG_LINES end;
