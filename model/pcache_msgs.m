-- page cache and memory port, one message per rule

const
  LINES: 2;
  MSHRS: 2;
  PAGES: 3;
  WBS: 2;
  -- requests in flight in each job slot
  REQUESTS: 3;
  JOB_SLOTS: 1;
  -- what the younger job may hold while the older one samples or groups
  YOUNG_MSHRS: 1;
  YOUNG_LINES: 1;
  -- set to true to let a job leave its slot and a new one enter, which swaps the older and younger slot
  JOBS_LEAVE: false;
  -- set to false to remove the wait on a write-back response before a refill
  WAIT_WB_BEFORE_REFILL: true;
  -- set to false to allow two write-backs of one page on the bus at once
  ONE_WB_PER_PAGE: true;
  -- set to true to add error responses, the discard and the drain that ends in a clear
  FATAL: false;
  -- set to false to end a drain while a write-back still owes its response
  DRAIN_WAITS_FOR_WRITES: true;
  -- set to false to leave flush out of the environment
  FLUSH: true;

type
  slot_t: scalarset(JOB_SLOTS);
  page_t: scalarset(PAGES);
  line_t: scalarset(LINES);
  mshr_t: scalarset(MSHRS);
  wb_t: scalarset(WBS);
  req_t: scalarset(REQUESTS);
  pos_t: 0..JOB_SLOTS*REQUESTS-1;
  count_t: 0..JOB_SLOTS*REQUESTS;
  kind_t: enum { Coord, Dist };

  line_state_t: enum { LineInvalid, LineFilling, LineValid };

  line_rec: record
    state: line_state_t;
    slot: slot_t;
    page: page_t;
    dirty: boolean;
    pin: count_t;
    copying: boolean;
    -- contents of the distance banks, which change only on a fill or a ret
    data_slot: slot_t;
    data_page: page_t;
    data_fresh: boolean;
  end;

  mshr_rec: record
    busy: boolean;
    slot: slot_t;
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
    slot: slot_t;
    page: page_t;
    line: line_t;
    fresh: boolean;
    wait_wb: array [wb_t] of boolean;
  end;

  req_state_t: enum { ReqFree, ReqWaiting, ReqReady, ReqDelivered };

  req_rec: record
    state: req_state_t;
    line: line_t;
    page: page_t;
  end;

  delivery_rec: record
    slot: slot_t;
    req: req_t;
  end;

  -- one read burst on the bus, identified by client and local ID
  rd_rec: record
    state: bus_state_t;
    slot: slot_t;
    page: page_t;
  end;

  -- one write burst on the bus, by local ID of the write-back client
  wr_rec: record
    state: bus_state_t;
    slot: slot_t;
    page: page_t;
    fresh: boolean;
  end;

var
  line: array [line_t] of line_rec;
  mshr: array [mshr_t] of mshr_rec;
  wb: array [wb_t] of wb_rec;
  request: array [slot_t] of array [req_t] of req_rec;
  -- the lanes retire pages of both slots in delivery order
  dlv_order: array [pos_t] of delivery_rec;
  dlv_count: count_t;
  flushing: array [slot_t] of boolean;
  -- bus: reads of the fill client by local ID (mshr, kind)
  fill_rd: array [mshr_t] of array [kind_t] of rd_rec;
  wr_bus: array [wb_t] of wr_rec;
  -- each slot has page regions of its own, so page p of slot 0 and page p of slot 1 are two records
  dram_fresh: array [slot_t] of array [page_t] of boolean;
  -- a drop ends the phase, and no request of that slot follows it
  dropped: array [slot_t] of boolean;
  -- discard from the slot's controller, raised by any fatal cause of that slot and lowered by its clear
  discard: array [slot_t] of boolean;
  -- the slot's job saw an error response or a discard, so its records are no longer checked
  lost: array [slot_t] of boolean;
  active: array [slot_t] of boolean;
  older: slot_t;

function line_holds(l: line_t; s: slot_t; p: page_t): boolean;
begin
  return line[l].state != LineInvalid & line[l].slot = s & line[l].page = p;
end;

function line_of(s: slot_t; p: page_t): line_t;
begin
  for l: line_t do
    if line_holds(l, s, p) then
      return l;
    end;
  end;
  error "line_of called for a page that is not cached";
end;

function cached(s: slot_t; p: page_t): boolean;
begin
  return exists l: line_t do line_holds(l, s, p) end;
end;

function holders(l: line_t): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    for r: req_t do
      if request[s][r].state != ReqFree & request[s][r].line = l then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function victim_ok(l: line_t): boolean;
begin
  return line[l].state != LineFilling & line[l].pin = 0 & !line[l].copying;
end;

function free_wb(): boolean;
begin
  return exists w: wb_t do wb[w].state = WbFree end;
end;

-- caps of the younger slot
function capped(s: slot_t): boolean;
begin
  return s != older & active[older];
end;

function lines_held(s: slot_t): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: line_t do
    if line[l].state != LineInvalid & line[l].slot = s & (line[l].state = LineFilling | line[l].pin > 0) then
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

-- a request that pins a line it does not already hold takes one more line of its slot
function may_pin(s: slot_t; l: line_t): boolean;
begin
  return !capped(s) | line[l].pin > 0 | line[l].state = LineFilling | lines_held(s) < YOUNG_LINES;
end;

function may_miss(s: slot_t): boolean;
begin
  return !capped(s) | (mshrs_held(s) < YOUNG_MSHRS & lines_held(s) < YOUNG_LINES);
end;

-- a write-back's line has been taken by a miss of the other slot
function taken_by_other(w: wb_t): boolean;
begin
  return line[wb[w].line].state != LineInvalid & line[wb[w].line].slot != wb[w].slot;
end;

function may_request(s: slot_t): boolean;
begin
  return active[s] & !dropped[s] & !discard[s];
end;

-- every other copy of a page becomes stale when a ret writes it
procedure make_stale(s: slot_t; p: page_t; keep: line_t);
begin
  if lost[s] then
    return;
  end;
  dram_fresh[s][p] := false;
  for l: line_t do
    if l != keep & !isundefined(line[l].data_page) then
      if line[l].data_slot = s & line[l].data_page = p then
        line[l].data_fresh := false;
      end;
    end;
  end;
  for w: wb_t do
    if wb[w].state != WbFree & wb[w].slot = s & wb[w].page = p then
      wb[w].fresh := false;
    end;
    if wr_bus[w].state != BusIdle & wr_bus[w].slot = s & wr_bus[w].page = p then
      wr_bus[w].fresh := false;
    end;
  end;
  for m: mshr_t do
    if mshr[m].busy & mshr[m].slot = s & mshr[m].page = p then
      mshr[m].fresh := false;
    end;
  end;
end;

-- A write-back belongs to the slot of the record it copies, which is the slot of the victim line and
-- not the slot of the miss that evicted it.
procedure wb_alloc(l: line_t; s: slot_t; p: page_t);
var found: boolean;
begin
  found := false;
  for w: wb_t do
    if !found & wb[w].state = WbFree then
      found := true;
      wb[w].state := WbCopy;
      wb[w].slot := s;
      wb[w].page := p;
      wb[w].line := l;
      undefine wb[w].fresh;
      for o: wb_t do
        wb[w].wait_wb[o] := ONE_WB_PER_PAGE & o != w & wb[o].state != WbFree & wb[o].slot = s & wb[o].page = p;
      end;
    end;
  end;
  assert found "write-back allocated without a free entry";
  line[l].copying := true;
end;

procedure req_free(s: slot_t; r: req_t);
begin
  request[s][r].state := ReqFree;
  undefine request[s][r].line;
  undefine request[s][r].page;
end;

procedure mshr_free(m: mshr_t);
begin
  mshr[m].busy := false;
  undefine mshr[m].slot;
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

procedure line_free(l: line_t);
begin
  line[l].state := LineInvalid;
  undefine line[l].slot;
  undefine line[l].page;
  line[l].dirty := false;
  line[l].pin := 0;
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
  undefine r.slot;
  undefine r.page;
end;

procedure wb_free(w: wb_t);
begin
  wb[w].state := WbFree;
  undefine wb[w].slot;
  undefine wb[w].page;
  undefine wb[w].line;
  undefine wb[w].fresh;
  for o: wb_t do
    wb[w].wait_wb[o] := false;
  end;
end;

-- Once a job has failed or is discarded, its records are never used again, so every freshness
-- flag of its slot is set to true to keep the states of a lost job from multiplying.
procedure lose_data(s: slot_t);
begin
  for l: line_t do
    if !isundefined(line[l].data_fresh) then
      if line[l].data_slot = s then
        line[l].data_fresh := true;
      end;
    end;
  end;
  for m: mshr_t do
    if mshr[m].busy & mshr[m].slot = s & !isundefined(mshr[m].fresh) then
      mshr[m].fresh := true;
    end;
  end;
  for w: wb_t do
    if wb[w].state != WbFree & wb[w].slot = s & !isundefined(wb[w].fresh) then
      wb[w].fresh := true;
    end;
    if wr_bus[w].state != BusIdle & wr_bus[w].slot = s then
      wr_bus[w].fresh := true;
    end;
  end;
  for p: page_t do
    dram_fresh[s][p] := true;
  end;
end;

-- a new job in slot s, whose build has written every record of its pages
procedure start_job(s: slot_t);
begin
  active[s] := true;
  flushing[s] := false;
  dropped[s] := false;
  discard[s] := false;
  lost[s] := false;
  for p: page_t do
    dram_fresh[s][p] := true;
  end;
  for o: slot_t do
    if o != s & active[o] then
      older := o;
    end;
  end;
  if forall o: slot_t do o = s | !active[o] end then
    older := s;
  end;
end;

-- The clear removes the entries of slot s only. Lines keep their copy flag while a write-back of
-- the other slot still has to copy their record, and a write-back of slot s that is dropped here
-- releases the line it was to copy, whichever slot that line now belongs to.
procedure clear_slot(s: slot_t);
var n: count_t;
begin
  for w: wb_t do
    if wb[w].state != WbFree & wb[w].slot = s then
      if wb[w].state = WbCopy then
        line[wb[w].line].copying := false;
      end;
      wb_free(w);
    end;
  end;
  for l: line_t do
    if line[l].state != LineInvalid & line[l].slot = s then
      line_free(l);
      line[l].copying := exists w: wb_t do wb[w].state = WbCopy & wb[w].line = l end;
    end;
  end;

  -- the slot's records left in the banks are never read again
  for l: line_t do
    if !isundefined(line[l].data_slot) & !line[l].copying then
      if line[l].data_slot = s then
        undefine line[l].data_slot;
        undefine line[l].data_page;
        undefine line[l].data_fresh;
      end;
    end;
  end;
  for m: mshr_t do
    if mshr[m].busy & mshr[m].slot = s then
      mshr_free(m);
    end;
  end;
  for r: req_t do
    req_free(s, r);
  end;

  -- the lanes drop the slot's pages and keep the other slot's in order
  n := 0;
  for i: pos_t do
    if i < dlv_count then
      if dlv_order[i].slot != s then
        dlv_order[n] := dlv_order[i];
        n := n + 1;
      end;
    end;
  end;
  for i: pos_t do
    if i >= n then
      undefine dlv_order[i];
    end;
  end;
  dlv_count := n;
end;

startstate "reset"
begin
  for l: line_t do
    line_free(l);
    line[l].copying := false;
    undefine line[l].data_slot;
    undefine line[l].data_page;
    undefine line[l].data_fresh;
  end;
  for m: mshr_t do
    mshr_free(m);
    for k: kind_t do
      rd_free(fill_rd[m][k]);
    end;
  end;
  for w: wb_t do
    wb_free(w);
    wr_bus[w].state := BusIdle;
    undefine wr_bus[w].slot;
    undefine wr_bus[w].page;
    undefine wr_bus[w].fresh;
  end;
  for s: slot_t do
    for r: req_t do
      req_free(s, r);
    end;
    active[s] := false;
  end;
  for i: pos_t do
    undefine dlv_order[i];
  end;
  dlv_count := 0;
  for s: slot_t do
    older := s;
  end;
  for s: slot_t do
    start_job(s);
  end;
end;

-- requests

ruleset s: slot_t; r: req_t; p: page_t do
  rule "request hits"
    may_request(s) & request[s][r].state = ReqFree & cached(s, p) & line[line_of(s, p)].state = LineValid
      & line[line_of(s, p)].pin < JOB_SLOTS * REQUESTS & may_pin(s, line_of(s, p))
  ==>
  var l: line_t;
  begin
    l := line_of(s, p);
    line[l].pin := line[l].pin + 1;
    request[s][r].state := ReqReady;
    request[s][r].line := l;
    request[s][r].page := p;
  end;

  rule "request joins a pending fill"
    may_request(s) & request[s][r].state = ReqFree & cached(s, p) & line[line_of(s, p)].state = LineFilling
      & line[line_of(s, p)].pin < JOB_SLOTS * REQUESTS
  ==>
  var l: line_t;
  begin
    l := line_of(s, p);
    line[l].pin := line[l].pin + 1;
    request[s][r].state := ReqWaiting;
    request[s][r].line := l;
    request[s][r].page := p;
  end;
end;

ruleset s: slot_t; r: req_t; p: page_t; v: line_t; m: mshr_t do
  rule "request misses"
    may_request(s) & request[s][r].state = ReqFree & !cached(s, p) & !mshr[m].busy & victim_ok(v)
      & may_miss(s)
      & !(line[v].state = LineValid & line[v].dirty & !discard[line[v].slot] & !free_wb())
  ==>
  begin
    -- the record of a discarded slot is dropped with its line
    if line[v].state = LineValid & line[v].dirty & !discard[line[v].slot] then
      wb_alloc(v, line[v].slot, line[v].page);
    end;
    mshr[m].busy := true;
    mshr[m].slot := s;
    mshr[m].line := v;
    mshr[m].page := p;
    undefine mshr[m].fresh;
    for w: wb_t do
      mshr[m].wait_wb[w] := WAIT_WB_BEFORE_REFILL & wb[w].state != WbFree & wb[w].slot = s & wb[w].page = p;
    end;
    line[v].state := LineFilling;
    line[v].slot := s;
    line[v].page := p;
    line[v].dirty := false;
    line[v].pin := 1;
    request[s][r].state := ReqWaiting;
    request[s][r].line := v;
    request[s][r].page := p;
  end;
end;

-- fills

ruleset m: mshr_t; k: kind_t do
  rule "read issued"
    mshr[m].busy & !discard[mshr[m].slot] & !mshr[m].issued[k] & !line[mshr[m].line].copying
      & (forall w: wb_t do !mshr[m].wait_wb[w] end)
  ==>
  begin
    if fill_rd[m][k].state != BusIdle then
      error "local read ID reused while its burst is outstanding";
    end;
    mshr[m].issued[k] := true;
    fill_rd[m][k].state := presented();
    fill_rd[m][k].slot := mshr[m].slot;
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
  -- response carry no record of the page, and the error belongs to the slot of the burst.
  rule "fill response"
    fill_rd[m][k].state = BusPending & (FATAL | !err)
  ==>
  var l: line_t;
  var s: slot_t;
  var p: page_t;
  var fresh: boolean;
  begin
    s := fill_rd[m][k].slot;
    p := fill_rd[m][k].page;
    fresh := dram_fresh[s][p] & !err;
    if !mshr[m].busy | !mshr[m].issued[k] | mshr[m].done[k] then
      error "fill response for an MSHR that expects none";
    end;
    if mshr[m].slot != s then
      error "fill response for an MSHR of the other slot";
    end;
    l := mshr[m].line;
    if line[l].state != LineFilling | line[l].slot != s | line[l].page != mshr[m].page then
      error "fill response for a line that is not filling its page";
    end;
    if line[l].copying then
      error "fill overwrites a record before its write-back copy";
    end;
    mshr[m].done[k] := true;
    rd_free(fill_rd[m][k]);
    if err then
      lost[s] := true;
    end;

    -- under discard the beats are taken and dropped, and the line stays filling until the clear
    if !discard[s] then
      if k = Dist then
        line[l].data_slot := s;
        line[l].data_page := p;
        line[l].data_fresh := fresh;
        mshr[m].fresh := fresh;
      end;
      if lost[s] then
        lose_data(s);
      end;
      if mshr[m].done[Coord] & mshr[m].done[Dist] then
        assert lost[s] | mshr[m].fresh "refill saw a stale distance record";
        line[l].state := LineValid;
        for r: req_t do
          if request[s][r].state = ReqWaiting & request[s][r].line = l then
            request[s][r].state := ReqReady;
          end;
        end;
        mshr_free(m);
      end;
    end;
  end;
end;

-- deliveries and returns

ruleset s: slot_t; r: req_t do
  rule "delivery"
    !discard[s] & request[s][r].state = ReqReady
  ==>
  var l: line_t;
  begin
    l := request[s][r].line;
    if line[l].state != LineValid | line[l].slot != s | line[l].page != request[s][r].page
        | line[l].pin = 0 then
      error "delivery from a line that does not hold its page";
    end;
    if line[l].data_slot != s then
      error "delivery carries the other slot's record";
    end;
    if line[l].data_page != request[s][r].page then
      error "delivery carries another page's record";
    end;
    assert lost[s] | line[l].data_fresh "delivery carries a stale distance record";
    request[s][r].state := ReqDelivered;
    dlv_order[dlv_count].slot := s;
    dlv_order[dlv_count].req := r;
    dlv_count := dlv_count + 1;
  end;
end;

ruleset write: boolean do
  rule "ret"
    dlv_count > 0
  ==>
  var s: slot_t;
  var r: req_t;
  var l: line_t;
  begin
    s := dlv_order[0].slot;
    r := dlv_order[0].req;
    l := request[s][r].line;
    if request[s][r].state != ReqDelivered | line[l].pin = 0 | line[l].state != LineValid
        | line[l].slot != s | line[l].page != request[s][r].page then
      error "ret for a line that is not pinned by a delivery";
    end;
    line[l].pin := line[l].pin - 1;
    if write & !discard[s] then
      line[l].dirty := true;
      line[l].data_fresh := true;
      make_stale(s, request[s][r].page, l);
    end;
    for i: pos_t do
      if i + 1 < dlv_count then
        dlv_order[i] := dlv_order[i + 1];
      end;
    end;
    dlv_count := dlv_count - 1;
    undefine dlv_order[dlv_count];
    req_free(s, r);
  end;
end;

-- write-backs

ruleset w: wb_t do
  -- Under discard a slot copies none of its records, except one whose line the other slot's miss
  -- has taken, because that miss's fill waits for the copy.
  rule "write-back copy"
    wb[w].state = WbCopy & (!discard[wb[w].slot] | taken_by_other(w))
  ==>
  var l: line_t;
  begin
    l := wb[w].line;
    if line[l].data_slot != wb[w].slot | line[l].data_page != wb[w].page then
      error "write-back copied another page's record";
    end;
    wb[w].fresh := line[l].data_fresh;
    wb[w].state := WbReady;
    line[l].copying := false;
  end;

  rule "write-back issued"
    wb[w].state = WbReady & !discard[wb[w].slot] & (forall o: wb_t do !wb[w].wait_wb[o] end)
  ==>
  begin
    if wr_bus[w].state != BusIdle then
      error "local write ID reused while its burst is outstanding";
    end;
    wb[w].state := WbIssued;
    wr_bus[w].state := presented();
    wr_bus[w].slot := wb[w].slot;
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
  var s: slot_t;
  begin
    s := wr_bus[w].slot;
    dram_fresh[s][wr_bus[w].page] := wr_bus[w].fresh & !err;
    if wb[w].state != WbIssued then
      error "write response for an entry that expects none";
    end;
    if wb[w].slot != s then
      error "write response for an entry of the other slot";
    end;
    wr_bus[w].state := BusIdle;
    undefine wr_bus[w].slot;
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
      lost[s] := true;
    end;
    if lost[s] then
      lose_data(s);
    end;
  end;
end;

-- flush and drop of one slot

ruleset s: slot_t do
  rule "flush starts"
    FLUSH & active[s] & !discard[s] & !flushing[s]
  ==>
  begin
    flushing[s] := true;
  end;

  rule "flush ends"
    flushing[s]
    & !(exists l: line_t do
      line[l].state = LineValid & line[l].slot = s & line[l].dirty & !line[l].copying end)
  ==>
  begin
    flushing[s] := false;
  end;

  -- a drop comes between the slot's phases, with none of its lines pinned or filling
  rule "drop"
    active[s] & !discard[s]
    & (forall l: line_t do line[l].state != LineInvalid & line[l].slot = s
      -> (line[l].pin = 0 & line[l].state != LineFilling) end)
    & (exists l: line_t do line[l].state = LineValid & line[l].slot = s end)
  ==>
  begin
    dropped[s] := true;
    for l: line_t do
      if line[l].state = LineValid & line[l].slot = s then
        line_free(l);
      end;
    end;
  end;
end;

ruleset s: slot_t; l: line_t do
  rule "flush writes back a line"
    !discard[s] & flushing[s] & line[l].state = LineValid & line[l].slot = s & line[l].dirty
      & !line[l].copying & free_wb()
  ==>
  begin
    wb_alloc(l, s, line[l].page);
    line[l].dirty := false;
  end;
end;

-- jobs leave and enter

ruleset s: slot_t do
  -- a job leaves once every request, line, fill and write of its slot has ended
  rule "job leaves"
    JOBS_LEAVE & active[s] & !discard[s] & !flushing[s]
    & (forall r: req_t do request[s][r].state = ReqFree end)
    & (forall l: line_t do line[l].state = LineInvalid | line[l].slot != s end)
    & (forall m: mshr_t do !mshr[m].busy | mshr[m].slot != s end)
    & (forall w: wb_t do wb[w].state = WbFree | wb[w].slot != s end)
  ==>
  begin
    active[s] := false;
  end;

  rule "job enters"
    JOBS_LEAVE & !active[s]
  ==>
  begin
    start_job(s);
  end;
end;

-- discard and drain of one slot

ruleset s: slot_t do
  -- any fatal cause of the slot (an error response, an overflow, an abort) raises its discard at any time
  rule "discard rises"
    FATAL & active[s] & !discard[s]
  ==>
  begin
    discard[s] := true;
    flushing[s] := false;
    lost[s] := true;
    lose_data(s);
  end;

  -- The drain ends once the slot has no read and no write-back on the bus, by its own count. A
  -- response that comes after the clear is an error, because no state expects it.
  rule "drain ends and clear"
    discard[s]
    & (forall m: mshr_t do forall k: kind_t do !(mshr[m].busy & mshr[m].slot = s & mshr[m].issued[k] & !mshr[m].done[k]) end end)
    & (!DRAIN_WAITS_FOR_WRITES | (forall w: wb_t do wb[w].state = WbFree | wb[w].slot != s | wb[w].state != WbIssued end))
  ==>
  begin
    clear_slot(s);
    discard[s] := false;
    if JOBS_LEAVE then
      active[s] := false;
    else
      start_job(s);
    end;
  end;
end;

-- properties

invariant "a page is held by at most one line"
  forall a: line_t do forall b: line_t do
    (a != b & line[a].state != LineInvalid & line[b].state != LineInvalid)
      -> !(line[a].slot = line[b].slot & line[a].page = line[b].page)
  end end;

invariant "a filling line has exactly one MSHR"
  forall l: line_t do
    (line[l].state = LineFilling) = (exists m: mshr_t do mshr[m].busy & mshr[m].line = l end)
  end;

invariant "an MSHR fills the page its line is tagged with, for its own slot"
  forall m: mshr_t do
    mshr[m].busy -> (line[mshr[m].line].state = LineFilling & line[mshr[m].line].slot = mshr[m].slot
      & line[mshr[m].line].page = mshr[m].page)
  end;

invariant "pin count equals the requests holding the line"
  forall l: line_t do
    line[l].pin = holders(l)
  end;

invariant "a request holds a line of its own slot and page"
  forall s: slot_t do forall r: req_t do
    request[s][r].state != ReqFree
      -> (line[request[s][r].line].state != LineInvalid & line[request[s][r].line].slot = s
        & line[request[s][r].line].page = request[s][r].page)
  end end;

invariant "a dirty line is valid"
  forall l: line_t do line[l].dirty -> line[l].state = LineValid end;

invariant "a valid line holds the latest record of its page"
  forall l: line_t do
    line[l].state = LineValid
      -> (line[l].data_slot = line[l].slot & line[l].data_page = line[l].page
        & (lost[line[l].slot] | line[l].data_fresh))
  end;

invariant "memory is up to date for a page with no dirty line and no write-back"
  forall s: slot_t do forall p: page_t do
    (active[s] & !dropped[s] & !lost[s]
      & !(exists l: line_t do line[l].state = LineValid & line[l].slot = s & line[l].page = p & line[l].dirty end)
      & !(exists w: wb_t do wb[w].state != WbFree & wb[w].slot = s & wb[w].page = p end))
    -> dram_fresh[s][p]
  end end;

invariant "the younger slot keeps within its MSHRs"
  forall s: slot_t do capped(s) -> mshrs_held(s) <= YOUNG_MSHRS end;

invariant "the younger slot keeps within its lines"
  forall s: slot_t do capped(s) -> lines_held(s) <= YOUNG_LINES end;

invariant "an idle slot holds nothing"
  forall s: slot_t do
    !active[s]
      -> ((forall l: line_t do line[l].state = LineInvalid | line[l].slot != s end)
        & (forall m: mshr_t do !mshr[m].busy | mshr[m].slot != s end)
        & (forall w: wb_t do wb[w].state = WbFree | wb[w].slot != s end)
        & (forall r: req_t do request[s][r].state = ReqFree end))
  end;

liveness "every request, fill and write-back completes"
  (forall s: slot_t do forall r: req_t do request[s][r].state = ReqFree end end)
  & (forall m: mshr_t do !mshr[m].busy end)
  & (forall w: wb_t do wb[w].state = WbFree end);

liveness "every drain ends"
  forall s: slot_t do !discard[s] end;
