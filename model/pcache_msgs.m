-- page cache and memory port, one message per rule

const
  LINES: 2;
  MSHRS: 2;
  PAGES: 3;
  WBS: 2;
  SLOTS: 3;
  -- set to false to remove the wait on a write-back response before a refill
  WAIT_WB_BEFORE_REFILL: true;
  -- set to false to allow two write-backs of one page on the bus at once
  ONE_WB_PER_PAGE: true;
  -- set to true to add error responses, the discard and the drain that ends in a clear
  FATAL: false;
  -- set to false to end a drain while a write-back still owes its response
  DRAIN_WAITS_FOR_WRITES: true;

type
  page_t: scalarset(PAGES);
  line_t: scalarset(LINES);
  mshr_t: scalarset(MSHRS);
  wb_t: scalarset(WBS);
  slot_t: scalarset(SLOTS);
  pos_t: 0..SLOTS-1;
  count_t: 0..SLOTS;
  kind_t: enum { Coord, Dist };

  line_state_t: enum { LineInvalid, LineFilling, LineValid };

  line_rec: record
    state: line_state_t;
    page: page_t;
    dirty: boolean;
    pin: count_t;
    copying: boolean;
    -- contents of the distance banks, which change only on a fill or a ret
    data_page: page_t;
    data_fresh: boolean;
  end;

  mshr_rec: record
    busy: boolean;
    line: line_t;
    page: page_t;
    issued: array [kind_t] of boolean;
    done: array [kind_t] of boolean;
    wait_wb: array [wb_t] of boolean;
    fresh: boolean;
  end;

  wb_state_t: enum { WbFree, WbCopy, WbReady, WbIssued };
  -- a burst is presented to the memory port, then taken by it, then answered
  bus_state_t: enum { BusIdle, BusPresented, BusPending };

  wb_rec: record
    state: wb_state_t;
    page: page_t;
    line: line_t;
    fresh: boolean;
    wait_wb: array [wb_t] of boolean;
  end;

  slot_state_t: enum { SlotFree, SlotWaiting, SlotReady, SlotDelivered };

  slot_rec: record
    state: slot_state_t;
    line: line_t;
    page: page_t;
  end;

  -- one read burst on the bus, identified by client and local ID
  rd_rec: record
    state: bus_state_t;
    page: page_t;
  end;

  -- one write burst on the bus, by local ID of the write-back client
  wr_rec: record
    state: bus_state_t;
    page: page_t;
    fresh: boolean;
  end;

var
  line: array [line_t] of line_rec;
  mshr: array [mshr_t] of mshr_rec;
  wb: array [wb_t] of wb_rec;
  slot: array [slot_t] of slot_rec;
  dlv_order: array [pos_t] of slot_t;
  dlv_count: count_t;
  flushing: boolean;
  -- bus: reads of the fill client by local ID (mshr, kind)
  fill_rd: array [mshr_t] of array [kind_t] of rd_rec;
  wr_bus: array [wb_t] of wr_rec;
  dram_fresh: array [page_t] of boolean;
  -- a drop ends the phase, and no request follows it
  dropped: boolean;
  -- discard from the sequencer, raised by any fatal cause and lowered by the clear
  discard: boolean;
  -- an error response was taken or discard rose, so the job's records are no longer checked
  lost: boolean;

function line_of(p: page_t): line_t;
begin
  for l: line_t do
    if line[l].state != LineInvalid & line[l].page = p then
      return l;
    end;
  end;
  error "line_of called for a page that is not cached";
end;

function cached(p: page_t): boolean;
begin
  return exists l: line_t do line[l].state != LineInvalid & line[l].page = p end;
end;

function holders(l: line_t): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if slot[s].state != SlotFree & slot[s].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

function victim_ok(l: line_t): boolean;
begin
  return line[l].state != LineFilling & line[l].pin = 0 & !line[l].copying;
end;

function free_mshr(): boolean;
begin
  return exists m: mshr_t do !mshr[m].busy end;
end;

function free_wb(): boolean;
begin
  return exists w: wb_t do wb[w].state = WbFree end;
end;

-- every other copy of a page becomes stale when a ret writes it
procedure make_stale(p: page_t; keep: line_t);
begin
  if lost then
    return;
  end;
  dram_fresh[p] := false;
  for l: line_t do
    if l != keep & !isundefined(line[l].data_page) then
      if line[l].data_page = p then
        line[l].data_fresh := false;
      end;
    end;
  end;
  for w: wb_t do
    if wb[w].state != WbFree & wb[w].page = p then
      wb[w].fresh := false;
    end;
    if wr_bus[w].state != BusIdle & wr_bus[w].page = p then
      wr_bus[w].fresh := false;
    end;
  end;
  for m: mshr_t do
    if mshr[m].busy & mshr[m].page = p then
      mshr[m].fresh := false;
    end;
  end;
end;

-- allocate a write-back of line l, whose record belongs to page p
procedure wb_alloc(l: line_t; p: page_t);
var found: boolean;
begin
  found := false;
  for w: wb_t do
    if !found & wb[w].state = WbFree then
      found := true;
      wb[w].state := WbCopy;
      wb[w].page := p;
      wb[w].line := l;
      undefine wb[w].fresh;
      for o: wb_t do
        wb[w].wait_wb[o] := ONE_WB_PER_PAGE & o != w & wb[o].state != WbFree & wb[o].page = p;
      end;
    end;
  end;
  assert found "write-back allocated without a free entry";
  line[l].copying := true;
end;

procedure slot_free(s: slot_t);
begin
  slot[s].state := SlotFree;
  undefine slot[s].line;
  undefine slot[s].page;
end;

procedure mshr_free(m: mshr_t);
begin
  mshr[m].busy := false;
  undefine mshr[m].line;
  undefine mshr[m].page;
  undefine mshr[m].fresh;
  for k: kind_t do
    mshr[m].issued[k] := false;
    mshr[m].done[k] := false;
  end;
  for w: wb_t do
    mshr[m].wait_wb[w] := false;
  end;
end;

-- Without discard a request that waits to be taken behaves as one that waits for its response, so
-- the port takes it at once to save states.
function presented(): bus_state_t;
begin
  if FATAL then
    return BusPresented;
  end;
  return BusPending;
end;

procedure rd_free(var r: rd_rec);
begin
  r.state := BusIdle;
  undefine r.page;
end;

procedure wb_free(w: wb_t);
begin
  wb[w].state := WbFree;
  undefine wb[w].page;
  undefine wb[w].line;
  undefine wb[w].fresh;
  for o: wb_t do
    wb[w].wait_wb[o] := false;
  end;
end;

-- Once a job has failed or is discarded, its records are never used again, so every freshness
-- flag is set to true to keep the states of a lost job from multiplying.
procedure lose_data();
begin
  for l: line_t do
    if !isundefined(line[l].data_fresh) then
      line[l].data_fresh := true;
    end;
  end;
  for m: mshr_t do
    if !isundefined(mshr[m].fresh) then
      mshr[m].fresh := true;
    end;
  end;
  for w: wb_t do
    if !isundefined(wb[w].fresh) then
      wb[w].fresh := true;
    end;
    if !isundefined(wr_bus[w].fresh) then
      wr_bus[w].fresh := true;
    end;
  end;
  for p: page_t do
    dram_fresh[p] := true;
  end;
end;

-- the cache's state at the start of a job, which the clear also restores
procedure reset_job();
begin
  for l: line_t do
    line[l].state := LineInvalid;
    undefine line[l].page;
    line[l].dirty := false;
    line[l].pin := 0;
    line[l].copying := false;
    undefine line[l].data_page;
    undefine line[l].data_fresh;
  end;
  for m: mshr_t do
    mshr_free(m);
  end;
  for w: wb_t do
    wb_free(w);
  end;
  for s: slot_t do
    slot_free(s);
  end;
  for i: pos_t do
    undefine dlv_order[i];
  end;
  dlv_count := 0;
  flushing := false;
  for p: page_t do
    dram_fresh[p] := true;
  end;
  dropped := false;
  discard := false;
  lost := false;
end;

startstate "reset"
begin
  reset_job();
  for m: mshr_t do
    for k: kind_t do
      rd_free(fill_rd[m][k]);
    end;
  end;
  for w: wb_t do
    wr_bus[w].state := BusIdle;
    undefine wr_bus[w].page;
    undefine wr_bus[w].fresh;
  end;
end;

-- requests

ruleset s: slot_t; p: page_t do
  rule "request hits"
    !dropped & !discard & slot[s].state = SlotFree & cached(p) & line[line_of(p)].state = LineValid
      & line[line_of(p)].pin < SLOTS
  ==>
  var l: line_t;
  begin
    l := line_of(p);
    line[l].pin := line[l].pin + 1;
    slot[s].state := SlotReady;
    slot[s].line := l;
    slot[s].page := p;
  end;

  rule "request joins a pending fill"
    !dropped & !discard & slot[s].state = SlotFree & cached(p) & line[line_of(p)].state = LineFilling
      & line[line_of(p)].pin < SLOTS
  ==>
  var l: line_t;
  begin
    l := line_of(p);
    line[l].pin := line[l].pin + 1;
    slot[s].state := SlotWaiting;
    slot[s].line := l;
    slot[s].page := p;
  end;
end;

ruleset s: slot_t; p: page_t; v: line_t; m: mshr_t do
  rule "request misses"
    !dropped & !discard & slot[s].state = SlotFree & !cached(p) & !mshr[m].busy & victim_ok(v)
      & !(line[v].state = LineValid & line[v].dirty & !free_wb())
  ==>
  begin
    if line[v].state = LineValid & line[v].dirty then
      wb_alloc(v, line[v].page);
    end;
    mshr[m].busy := true;
    mshr[m].line := v;
    mshr[m].page := p;
    undefine mshr[m].fresh;
    for w: wb_t do
      mshr[m].wait_wb[w] := WAIT_WB_BEFORE_REFILL & wb[w].state != WbFree & wb[w].page = p;
    end;
    line[v].state := LineFilling;
    line[v].page := p;
    line[v].dirty := false;
    line[v].pin := 1;
    slot[s].state := SlotWaiting;
    slot[s].line := v;
    slot[s].page := p;
  end;
end;

-- fills

ruleset m: mshr_t; k: kind_t do
  rule "read issued"
    !discard & mshr[m].busy & !mshr[m].issued[k] & !line[mshr[m].line].copying
      & (forall w: wb_t do !mshr[m].wait_wb[w] end)
  ==>
  begin
    if fill_rd[m][k].state != BusIdle then
      error "local read ID reused while its burst is outstanding";
    end;
    mshr[m].issued[k] := true;
    fill_rd[m][k].state := presented();
    fill_rd[m][k].page := mshr[m].page;
  end;

  -- a presented request stays until the port takes it, also under discard
  rule "read taken"
    fill_rd[m][k].state = BusPresented
  ==>
  begin
    fill_rd[m][k].state := BusPending;
  end;
end;

ruleset m: mshr_t; k: kind_t; err: boolean do
  -- The memory serves a read as it responds, in any order across IDs. The beats of an error
  -- response carry no record of the page.
  rule "fill response"
    fill_rd[m][k].state = BusPending & (FATAL | !err)
  ==>
  var l: line_t;
  var p: page_t;
  var fresh: boolean;
  begin
    p := fill_rd[m][k].page;
    fresh := dram_fresh[p] & !err;
    if !mshr[m].busy | !mshr[m].issued[k] | mshr[m].done[k] then
      error "fill response for an MSHR that expects none";
    end;
    l := mshr[m].line;
    if line[l].state != LineFilling | line[l].page != mshr[m].page then
      error "fill response for a line that is not filling its page";
    end;
    if line[l].copying then
      error "fill overwrites a record before its write-back copy";
    end;
    mshr[m].done[k] := true;
    rd_free(fill_rd[m][k]);
    if err then
      lost := true;
    end;

    -- under discard the beats are taken and dropped, and the line stays filling until the clear
    if !discard then
      if k = Dist then
        line[l].data_page := p;
        line[l].data_fresh := fresh;
        mshr[m].fresh := fresh;
      end;
      if lost then
        lose_data();
      end;
      if mshr[m].done[Coord] & mshr[m].done[Dist] then
        assert lost | mshr[m].fresh "refill saw a stale distance record";
        line[l].state := LineValid;
        for s: slot_t do
          if slot[s].state = SlotWaiting & slot[s].line = l then
            slot[s].state := SlotReady;
          end;
        end;
        mshr_free(m);
      end;
    end;
  end;
end;

-- deliveries and returns

ruleset s: slot_t do
  rule "delivery"
    !discard & slot[s].state = SlotReady
  ==>
  var l: line_t;
  begin
    l := slot[s].line;
    if line[l].state != LineValid | line[l].page != slot[s].page | line[l].pin = 0 then
      error "delivery from a line that does not hold its page";
    end;
    if line[l].data_page != slot[s].page then
      error "delivery carries another page's record";
    end;
    assert lost | line[l].data_fresh "delivery carries a stale distance record";
    slot[s].state := SlotDelivered;
    dlv_order[dlv_count] := s;
    dlv_count := dlv_count + 1;
  end;
end;

ruleset write: boolean do
  rule "ret"
    dlv_count > 0
  ==>
  var s: slot_t;
  var l: line_t;
  begin
    s := dlv_order[0];
    l := slot[s].line;
    if slot[s].state != SlotDelivered | line[l].pin = 0 | line[l].state != LineValid
        | line[l].page != slot[s].page then
      error "ret for a line that is not pinned by a delivery";
    end;
    line[l].pin := line[l].pin - 1;
    if write & !discard then
      line[l].dirty := true;
      line[l].data_fresh := true;
      make_stale(slot[s].page, l);
    end;
    for i: pos_t do
      if i + 1 < dlv_count then
        dlv_order[i] := dlv_order[i + 1];
      end;
    end;
    dlv_count := dlv_count - 1;
    undefine dlv_order[dlv_count];
    slot_free(s);
  end;
end;

-- write-backs

ruleset w: wb_t do
  rule "write-back copy"
    !discard & wb[w].state = WbCopy
  ==>
  var l: line_t;
  begin
    l := wb[w].line;
    if line[l].data_page != wb[w].page then
      error "write-back copied another page's record";
    end;
    wb[w].fresh := line[l].data_fresh;
    wb[w].state := WbReady;
    line[l].copying := false;
  end;

  rule "write-back issued"
    !discard & wb[w].state = WbReady & (forall o: wb_t do !wb[w].wait_wb[o] end)
  ==>
  begin
    if wr_bus[w].state != BusIdle then
      error "local write ID reused while its burst is outstanding";
    end;
    wb[w].state := WbIssued;
    wr_bus[w].state := presented();
    wr_bus[w].page := wb[w].page;
    wr_bus[w].fresh := wb[w].fresh;
  end;

  -- the port takes the address and then every data beat, also under discard
  rule "write taken"
    wr_bus[w].state = BusPresented
  ==>
  begin
    wr_bus[w].state := BusPending;
  end;
end;

ruleset w: wb_t; err: boolean do
  -- The memory commits a write as it responds, in any order across IDs. A write with an error
  -- response leaves the record in memory unknown.
  rule "write response"
    wr_bus[w].state = BusPending & (FATAL | !err)
  ==>
  begin
    dram_fresh[wr_bus[w].page] := wr_bus[w].fresh & !err;
    if wb[w].state != WbIssued then
      error "write response for an entry that expects none";
    end;
    wr_bus[w].state := BusIdle;
    undefine wr_bus[w].page;
    undefine wr_bus[w].fresh;
    for o: wb_t do
      wb[o].wait_wb[w] := false;
    end;
    for m: mshr_t do
      mshr[m].wait_wb[w] := false;
    end;
    wb_free(w);
    if err then
      lost := true;
    end;
    if lost then
      lose_data();
    end;
  end;
end;

-- flush and drop

rule "flush starts"
  !discard & !flushing
==>
begin
  flushing := true;
end;

ruleset l: line_t do
  rule "flush writes back a line"
    !discard & flushing & line[l].state = LineValid & line[l].dirty & !line[l].copying & free_wb()
  ==>
  begin
    wb_alloc(l, line[l].page);
    line[l].dirty := false;
  end;
end;

rule "flush ends"
  flushing & !(exists l: line_t do line[l].state = LineValid & line[l].dirty & !line[l].copying end)
==>
begin
  flushing := false;
end;

-- drop comes between phases, with nothing pinned and no fill pending
rule "drop"
  !discard & (forall l: line_t do line[l].pin = 0 & line[l].state != LineFilling end)
  & (exists l: line_t do line[l].state = LineValid end)
==>
begin
  dropped := true;
  for l: line_t do
    if line[l].state = LineValid then
      line[l].state := LineInvalid;
      undefine line[l].page;
      line[l].dirty := false;
    end;
  end;
end;

-- discard and drain

-- any fatal cause (an error response, an overflow, an abort) raises discard at any time
rule "discard rises"
  FATAL & !discard
==>
begin
  discard := true;
  flushing := false;
  lost := true;
  lose_data();
end;

-- The drain ends once the cache has no read and no write-back on the bus, by its own count. A
-- response that comes after the clear is an error, because no state expects it.
rule "drain ends and clear"
  discard
  & (forall m: mshr_t do forall k: kind_t do !(mshr[m].issued[k] & !mshr[m].done[k]) end end)
  & (!DRAIN_WAITS_FOR_WRITES | (forall w: wb_t do wb[w].state != WbIssued end))
==>
begin
  reset_job();
end;

-- properties

invariant "a page is held by at most one line"
  forall a: line_t do forall b: line_t do
    (a != b & line[a].state != LineInvalid & line[b].state != LineInvalid) -> line[a].page != line[b].page
  end end;

invariant "a filling line has exactly one MSHR"
  forall l: line_t do
    (line[l].state = LineFilling) = (exists m: mshr_t do mshr[m].busy & mshr[m].line = l end)
  end;

invariant "an MSHR fills the page its line is tagged with"
  forall m: mshr_t do
    mshr[m].busy -> (line[mshr[m].line].state = LineFilling & line[mshr[m].line].page = mshr[m].page)
  end;

invariant "pin count equals the requests holding the line"
  forall l: line_t do
    line[l].pin = holders(l)
  end;

invariant "a dirty line is valid"
  forall l: line_t do line[l].dirty -> line[l].state = LineValid end;

invariant "a valid line holds the latest record of its page"
  forall l: line_t do
    line[l].state = LineValid -> (line[l].data_page = line[l].page & (lost | line[l].data_fresh))
  end;

invariant "memory is up to date for a page with no dirty line and no write-back"
  forall p: page_t do
    (!dropped & !lost
      & !(exists l: line_t do line[l].state = LineValid & line[l].page = p & line[l].dirty end)
      & !(exists w: wb_t do wb[w].state != WbFree & wb[w].page = p end))
    -> dram_fresh[p]
  end;

liveness "every request, fill and write-back completes"
  (forall s: slot_t do slot[s].state = SlotFree end)
  & (forall m: mshr_t do !mshr[m].busy end)
  & (forall w: wb_t do wb[w].state = WbFree end);

liveness "every drain ends"
  !discard;
