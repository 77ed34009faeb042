-- =============================================================================
-- nfm_rcache_pipe.m
-- Record path pipeline model, cycle by cycle
-- =============================================================================

-- Stages
-- The arbiter grants one operation per cycle into the tag stage (T). A hit
-- reads its line there and waits in the exec input register (X). The first
-- nfm_exec stage (E1) takes the replay port and X in turns when both have an
-- operation, and computes the new line. The second stage (E2) writes it at
-- the end of the next cycle and forwards it to E1. An operation of a chain
-- after the first takes its line from E2 or from the data array, which
-- stands for the forwarding of the later nfm_exec stages across the one
-- operation from X between two of a chain. The data array read returns the
-- line as it was at the start of the cycle. The two 32-bit halves are one
-- step here.

-- Parking
-- All records share one set. A record operation never waits in the tag
-- stage. A miss that finds no eligible way, or whose record waits for the B
-- response of its write-back, is parked, and every later miss parks behind
-- it in arrival order. A hit that finds X held, and a miss or a chain join
-- that finds no tracker or chain entry, is parked ready to retry. While an
-- entry waits for a tracker or a chain entry, a new chain join parks too,
-- unless two of each are free. A join on a chain whose fill has returned
-- parks while another fill waits, which one tracker never reaches. A head
-- that has retried PARK_CLAIM times for want of a way claims the set, and
-- every new operation parks behind it until it leaves.
-- The head of the park retries through the tag stage once it is woken: by a
-- freed tracker, by a B response, by the departure of the entry ahead of
-- it, or at once when a way is held only between tag check and data write
-- or a resource was missing. A woken head takes the tag stage ahead of the
-- arbiter, at any cycle. Flush steps still wait in the tag stage.

-- Sizes
-- Two records in two ways, so that a hit waits in X while a chain replays.
-- model/run.sh also checks a copy with three records in one way, so that
-- misses of several records park in a full set.

const
  REC_COUNT     : 2;
  WAY_COUNT     : 2;
  TRACKER_COUNT : 1;
  CHAIN_SIZE    : 2;
  INFLIGHT_MAX  : 2;
  PARK_SIZE     : 2;
  WB_SLOTS      : 1;
  PARK_CLAIM    : 2;

type
  rec_t       : scalarset(REC_COUNT);
  trk_t       : scalarset(TRACKER_COUNT);
  way_t       : 0..WAY_COUNT-1;
  seq_t       : 0..INFLIGHT_MAX-1;
  count_t     : 0..INFLIGHT_MAX;
  chain_idx_t : 0..CHAIN_SIZE-1;
  chain_cnt_t : 0..CHAIN_SIZE;
  fillq_idx_t : 0..TRACKER_COUNT-1;
  fillq_cnt_t : 0..TRACKER_COUNT;
  park_idx_t  : 0..PARK_SIZE-1;
  park_cnt_t  : 0..PARK_SIZE;

  -- EXP keeps the line (an export, an unexpired timeout check, or any
  -- export whose credit claim is refused). FLUSH is the flush request from
  -- nfm_cmd and FLS a flush step on one way.
  kind_t : enum { UPD, EXP, INV, FLUSH, FLS };

  -- seq counts the older operations of the same record past the arbiter
  op_t : record
    kind : kind_t;
    rec  : rec_t;
    seq  : seq_t;
    pre  : boolean;
    way  : way_t;
  end;

  -- Ghosts of one copy of a record: fresh while it holds every operation
  -- applied so far, fp when it holds every operation accepted before the
  -- flush point
  data_t : record
    fresh : boolean;
    fp    : boolean;
  end;

  line_state_t : enum { L_FREE, L_VALID, L_RSV };

  line_t : record
    state : line_state_t;
    rec   : rec_t;
    dirty : boolean;
    data  : data_t;
    trk   : trk_t;
  end;

  trk_state_t : enum { T_READ, T_FILL };

  tracker_t : record
    state : trk_state_t;
    rec   : rec_t;
    way   : way_t;
    count : chain_cnt_t;
    chain : array[chain_idx_t] of op_t;
    fill  : data_t;
    noted : boolean;
  end;

  xreg_t : record
    op   : op_t;
    data : data_t;
  end;

  e2_t : record
    way  : way_t;
    rec  : rec_t;
    data : data_t;
    dp   : boolean;
    pre  : boolean;
  end;

  wb_t : record
    rec  : rec_t;
    data : data_t;
    flag : boolean;
  end;

  flush_state_t : enum { F_IDLE, F_DRAIN, F_WALK, F_WAIT };

var
  draining   : boolean;

  -- pipeline
  tstage     : op_t;
  tretry     : boolean;
  twoken     : boolean;
  park       : array[park_idx_t] of op_t;
  park_count : park_cnt_t;
  park_ready : boolean;
  park_res   : array[park_idx_t] of boolean;
  park_tries : 0..PARK_CLAIM;
  x_turn     : boolean;
  xreg       : xreg_t;
  e2         : e2_t;

  -- tables
  lines      : array[way_t] of line_t;
  trackers   : array[trk_t] of tracker_t;
  fillq      : array[fillq_idx_t] of trk_t;
  fillq_count: fillq_cnt_t;
  wb         : wb_t;

  -- outside
  dram       : array[rec_t] of data_t;

  -- flush
  fl_state   : flush_state_t;
  fl_way     : way_t;

  -- ghost: operations accepted by the arbiter and not yet applied
  owed       : array[rec_t] of count_t;

-- =============================================================================
-- Queries
-- =============================================================================

function Busy(t: trk_t): boolean;
begin
  return !isundefined(trackers[t].state);
end;

function ChainTotal(): count_t;
var n: count_t;
begin
  n := 0;
  for t: trk_t do
    if Busy(t) then n := n + trackers[t].count; end;
  end;
  return n;
end;

function IsRecordOp(o: op_t): boolean;
begin
  return !isundefined(o.kind) & o.kind != FLS & o.kind != FLUSH;
end;

-- Operations of a record between the arbiter and the data write
function InFlight(r: rec_t; pre_only: boolean): count_t;
var n: count_t;
begin
  n := 0;
  if IsRecordOp(tstage) then
    if tstage.rec = r & (tstage.pre | !pre_only) then n := n + 1; end;
  end;
  if !isundefined(xreg.op.kind) then
    if xreg.op.rec = r & (xreg.op.pre | !pre_only) then n := n + 1; end;
  end;
  for p: park_idx_t do
    if p < park_count then
      if park[p].rec = r & (park[p].pre | !pre_only) then n := n + 1; end;
    end;
  end;
  for t: trk_t do
    if Busy(t) then
      if trackers[t].rec = r then
        for c: chain_idx_t do
          if c < trackers[t].count then
            if trackers[t].chain[c].pre | !pre_only then n := n + 1; end;
          end;
        end;
      end;
    end;
  end;
  return n;
end;

function PreAny(): boolean;
begin
  return (exists r: rec_t do InFlight(r, true) > 0 end)
       | (!isundefined(e2.way) & e2.pre);
end;

function WbHolds(r: rec_t): boolean;
begin
  return !isundefined(wb.rec) & wb.rec = r;
end;

function Cached(r: rec_t): boolean;
begin
  return exists w: way_t do lines[w].state != L_FREE & lines[w].rec = r end;
end;

-- A victim has no tracker and no operation between tag check and data write
function Eligible(v: way_t): boolean;
begin
  return lines[v].state != L_RSV
       & (isundefined(xreg.op.kind) | xreg.op.way != v) -- [victim-inflight]
       & (isundefined(e2.way) | e2.way != v) -- [victim-inflight]
       & !(lines[v].state = L_VALID & lines[v].dirty & !isundefined(wb.rec));
end;

-- A parked entry waits for a tracker or a chain entry
function ParkResource(): boolean;
begin
  return exists p: park_idx_t do p < park_count & park_res[p] end;
end;

function FreeTracker(): boolean;
begin
  return exists t: trk_t do !Busy(t) end;
end;

-- Two trackers, two chain entries and two write-back slots free, so that a
-- new operation may take one while an entry is parked for one. With one
-- tracker and one write-back slot this never holds at the model's sizes.
function Spare(): boolean;
var n: 0..TRACKER_COUNT;
begin
  n := 0;
  for t: trk_t do
    if !Busy(t) then n := n + 1; end;
  end;
  return n >= 2 & ChainTotal() + 2 <= CHAIN_SIZE & WB_SLOTS >= 2;
end;

-- A miss on this record can take no way now
function Stalled(r: rec_t): boolean;
begin
  if WbHolds(r) then return true; end; -- [wait-b]
  return !(exists v: way_t do Eligible(v) end);
end;

-- A way is held only between tag check and data write, which ends without
-- an event
function StallShort(r: rec_t): boolean;
begin
  return !WbHolds(r)
       & exists w: way_t do
           lines[w].state != L_RSV
           & ((!isundefined(xreg.op.kind) & xreg.op.way = w)
              | (!isundefined(e2.way) & e2.way = w))
         end;
end;

-- A chain whose fill has returned takes joins only while it is served and
-- no other fill waits
function Closed(t: trk_t): boolean;
begin
  return trackers[t].state = T_FILL & !(fillq[0] = t & fillq_count = 1);
end;

-- The head of the park holds the set
function Claimed(): boolean;
begin
  return park_count > 0 & park_tries = PARK_CLAIM;
end;

-- The tag stage holds a miss that can allocate this cycle
function Allocates(): boolean;
begin
  return IsRecordOp(tstage)
       & !Cached(tstage.rec)
       & (tretry | park_count = 0)
       & FreeTracker()
       & ChainTotal() < CHAIN_SIZE
       & !Stalled(tstage.rec);
end;

function Quiescent(): boolean;
begin
  return isundefined(tstage.kind)
       & park_count = 0
       & isundefined(xreg.op.kind)
       & isundefined(e2.way)
       & (forall t: trk_t do !Busy(t) end)
       & isundefined(wb.rec)
       & fl_state = F_IDLE;
end;

function OwnerFresh(r: rec_t): boolean;
begin
  for w: way_t do
    if lines[w].state = L_VALID & lines[w].rec = r then
      return lines[w].data.fresh;
    end;
  end;
  if WbHolds(r) then
    return wb.data.fresh;
  end;
  return dram[r].fresh;
end;

-- =============================================================================
-- Actions
-- =============================================================================

-- Age the other operations of a record by one position
procedure Retire(r: rec_t);
begin
  if IsRecordOp(tstage) then
    if tstage.rec = r then
      assert tstage.seq > 0 "order: younger operation ahead of an older one";
      tstage.seq := tstage.seq - 1;
    end;
  end;
  if !isundefined(xreg.op.kind) then
    if xreg.op.rec = r then
      assert xreg.op.seq > 0 "order: younger operation ahead of an older one";
      xreg.op.seq := xreg.op.seq - 1;
    end;
  end;
  for p: park_idx_t do
    if p < park_count then
      if park[p].rec = r then
        assert park[p].seq > 0 "order: younger operation ahead of an older one";
        park[p].seq := park[p].seq - 1;
      end;
    end;
  end;
  for t: trk_t do
    if Busy(t) then
      if trackers[t].rec = r then
        for c: chain_idx_t do
          if c < trackers[t].count then
            assert trackers[t].chain[c].seq > 0 "order: younger operation ahead of an older one";
            trackers[t].chain[c].seq := trackers[t].chain[c].seq - 1;
          end;
        end;
      end;
    end;
  end;
end;

-- The lower copy that a clean line of the record equals
procedure MarkBacking(r: rec_t);
begin
  if WbHolds(r) then
    wb.data.fp := true;
  else
    dram[r].fp := true;
  end;
end;

-- Every other copy of the record goes stale when its value changes
procedure Supersede(r: rec_t);
begin
  for w: way_t do
    if lines[w].state != L_FREE & lines[w].rec = r then
      if !isundefined(lines[w].data.fresh) then lines[w].data.fresh := false; end;
    end;
  end;
  if !isundefined(xreg.op.kind) then
    if xreg.op.rec = r then xreg.data.fresh := false; end;
  end;
  if !isundefined(e2.way) then
    if e2.rec = r then e2.data.fresh := false; end;
  end;
  for t: trk_t do
    if Busy(t) then
      if trackers[t].rec = r & !isundefined(trackers[t].fill.fresh) then
        trackers[t].fill.fresh := false;
      end;
    end;
  end;
  if WbHolds(r) then wb.data.fresh := false; end;
  dram[r].fresh := false;
end;

procedure IssueWriteBack(r: rec_t; d: data_t);
begin
  if !isundefined(wb.rec) then
    error "ownership: write-back buffer overrun";
  end;
  wb.rec := r;
  wb.data := d;
  wb.flag := fl_state = F_DRAIN | fl_state = F_WALK; -- [flag-new]
end;

-- Flush point: note the operations and trackers in flight, and mark the
-- copies that already hold everything accepted
procedure FlushPoint();
begin
  if IsRecordOp(tstage) then tstage.pre := true; end;
  if !isundefined(xreg.op.kind) then xreg.op.pre := true; end;
  for p: park_idx_t do
    if p < park_count then park[p].pre := true; end;
  end;
  for t: trk_t do
    if Busy(t) then
      trackers[t].noted := true;
      for c: chain_idx_t do
        if c < trackers[t].count then trackers[t].chain[c].pre := true; end;
      end;
    end;
  end;
  if !isundefined(e2.way) then
    e2.pre := true;
    if InFlight(e2.rec, true) = 0 then
      e2.data.fp := true;
    end;
  end;
  for r: rec_t do
    if InFlight(r, true) = 0 & !(!isundefined(e2.way) & e2.rec = r) then
      if Cached(r) then
        for w: way_t do
          if lines[w].state = L_VALID & lines[w].rec = r then
            lines[w].data.fp := true;
            if !lines[w].dirty then MarkBacking(r); end;
          end;
        end;
      else
        MarkBacking(r);
      end;
    end;
  end;
  if !isundefined(wb.rec) then
    wb.flag := true;
  end;
  fl_state := F_DRAIN; -- [drain]
end;

procedure ClearGhosts();
begin
  for w: way_t do
    if !isundefined(lines[w].data.fp) then lines[w].data.fp := false; end;
  end;
  for r: rec_t do dram[r].fp := false; end;
  if !isundefined(wb.rec) then wb.data.fp := false; wb.flag := false; end;
  if !isundefined(xreg.op.kind) then
    xreg.op.pre := false;
    if !isundefined(xreg.data.fp) then xreg.data.fp := false; end;
  end;
  if !isundefined(e2.way) then
    e2.data.fp := false;
    e2.pre := false;
  end;
  if IsRecordOp(tstage) then tstage.pre := false; end;
  for p: park_idx_t do
    if p < park_count then park[p].pre := false; end;
  end;
  for t: trk_t do
    if Busy(t) then
      trackers[t].noted := false;
      if !isundefined(trackers[t].fill.fp) then trackers[t].fill.fp := false; end;
      for c: chain_idx_t do
        if c < trackers[t].count then trackers[t].chain[c].pre := false; end;
      end;
    end;
  end;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "after reset"
begin
  draining := false;
  undefine tstage;
  tretry := false;
  twoken := false;
  undefine park;
  park_count := 0;
  park_ready := false;
  for p: park_idx_t do park_res[p] := false; end;
  park_tries := 0;
  x_turn := false;
  undefine xreg;
  undefine e2;
  for w: way_t do
    undefine lines[w];
    lines[w].state := L_FREE;
  end;
  undefine trackers;
  undefine fillq;
  fillq_count := 0;
  undefine wb;
  for r: rec_t do
    dram[r].fresh := true;
    dram[r].fp := false;
    owed[r] := 0;
  end;
  fl_state := F_IDLE;
  undefine fl_way;
end;

-- =============================================================================
-- Environment, between clock edges
-- =============================================================================

-- Deadlock check: once the sources stop, the record path must drain to
-- rest, or the run stops in a state where no rule changes anything
rule "sources stop"
  !draining & !Quiescent()
==>
begin
  draining := true;
end;

rule "sources resume"
  draining & Quiescent()
==>
begin
  draining := false;
end;

ruleset t: trk_t do
  rule "DRAM fill"
    Busy(t) & trackers[t].state = T_READ
  ==>
  begin
    trackers[t].fill := dram[trackers[t].rec];
    trackers[t].state := T_FILL;
    fillq[fillq_count] := t;
    fillq_count := fillq_count + 1;
  end;
end;

rule "DRAM B response"
  !isundefined(wb.rec)
==>
var r: rec_t;
begin
  r := wb.rec;
  dram[r] := wb.data;
  undefine wb;
  if park_count > 0 then park_ready := true; end; -- [wake-b]
  if tretry then twoken := true; end; -- [wake-b]
end;

-- =============================================================================
-- Clock edge
-- =============================================================================

-- The arbiter input is a parameter of the edge: an operation or the flush
-- request (FLUSH) offered in this cycle, or nothing (FLS). An operation that
-- finds the tag stage busy is offered again later.
ruleset v: way_t; retry: boolean; ak: kind_t; ar: rec_t do
  rule "cycle"
    (Allocates() -> Eligible(v)) & (!Allocates() -> v = 0)
    & (retry -> park_count > 0 & park_ready)
    & (ak != FLS -> !draining)
    & (ak = FLUSH -> fl_state = F_IDLE)
  ==>
  var
    e_valid  : boolean;
    e_replay : boolean;
    e_last   : boolean;
    e_trk    : trk_t;
    e_op     : op_t;
    e_in     : data_t;
    e_next   : e2_t;
    x_moves  : boolean;
    t_done   : boolean;
    t_hit    : boolean;
    t_join   : boolean;
    t_alloc  : boolean;
    t_clear  : boolean;
    t_way    : way_t;
    t_park   : boolean;
    t_repark : boolean;
    t_short  : boolean;
    t_res    : boolean;
    t_freed  : boolean;
    t_jtrk   : trk_t;
    t_read   : data_t;
    spec     : boolean;
    new_trk  : trk_t;
    r        : rec_t;
    w        : way_t;
    n        : count_t;
  begin
    ----------------------------------------------------------------------------
    -- E1 input: replay port and X in turns; E2 forwards to E1
    e_valid := false;
    e_replay := false;
    e_last := false;
    x_moves := false;
    undefine e_trk;
    undefine e_op;
    undefine e_in;
    undefine e_next;
    if fillq_count > 0 & !(x_turn & !isundefined(xreg.op.kind)) then -- [replay-turn]
      e_valid := true;
      e_replay := true;
      e_trk := fillq[0];
      e_last := trackers[e_trk].count = 1;
      e_op := trackers[e_trk].chain[0];
      e_op.way := trackers[e_trk].way;
      e_in := trackers[e_trk].fill;
      if isundefined(trackers[e_trk].fill.fresh) then
        e_in := lines[e_op.way].data; -- [replay-array]
      end;
      undefine trackers[e_trk].fill;
      x_turn := !isundefined(xreg.op.kind);
    elsif !isundefined(xreg.op.kind) then
      e_valid := true;
      x_moves := true;
      e_op := xreg.op;
      e_in := xreg.data;
      x_turn := false;
    end;
    if e_valid & !isundefined(e2.way) then
      if e2.way = e_op.way then
        e_in := e2.data;
      end;
    end;

    ----------------------------------------------------------------------------
    -- Tag stage decision, on the state at the start of the cycle
    t_done := false;
    t_hit := false;
    t_join := false;
    t_alloc := false;
    t_clear := false;
    t_park := false;
    t_repark := false;
    t_short := false;
    t_res := false;
    t_freed := false;
    undefine t_way;
    undefine t_jtrk;
    undefine t_read;
    if !isundefined(tstage.kind) then
      if tstage.kind = FLS then
        -- a flush step waits while E2 writes its line, whose data it would
        -- otherwise read before the first write after an invalidate
        t_way := tstage.way;
        if !isundefined(e2.way) & e2.way = t_way then -- [flush-wait-write]
        elsif lines[t_way].state = L_VALID & lines[t_way].dirty then
          if isundefined(wb.rec) then
            t_done := true;
            t_clear := true;
          end;
        else
          t_done := true;
        end;
      else
        for w2: way_t do
          if lines[w2].state != L_FREE & lines[w2].rec = tstage.rec then
            t_way := w2;
          end;
        end;
        if !tretry & (exists p: park_idx_t do p < park_count & park[p].rec = tstage.rec end) then -- [park-record]
          t_done := true;
          t_park := true;
        elsif !tretry & Claimed() then -- [claim]
          t_done := true;
          t_park := true;
        elsif isundefined(t_way) then
          if !tretry & park_count > 0 then
            t_done := true;
            t_park := true;
          elsif Stalled(tstage.rec) then
            t_done := true;
            t_short := StallShort(tstage.rec);
            if tretry then
              t_repark := true;
              if !WbHolds(tstage.rec) & park_tries < PARK_CLAIM then
                park_tries := park_tries + 1;
              end;
            else
              t_park := true;
            end;
          elsif Allocates() then
            t_done := true;
            t_alloc := true;
          else
            t_done := true;
            t_short := true;
            t_res := true;
            if tretry then t_repark := true; else t_park := true; end;
          end;
        elsif lines[t_way].state = L_VALID then
          t_done := true;
          if isundefined(xreg.op.kind) | x_moves then
            t_hit := true;
          else
            t_short := true; -- [park-hit]
            if tretry then t_repark := true; else t_park := true; end;
          end;
        elsif Closed(lines[t_way].trk) then
          t_done := true;
          if tretry then t_repark := true; else t_park := true; end;
        else
          t_done := true;
          if ChainTotal() < CHAIN_SIZE & (tretry | !ParkResource() | Spare()) then -- [join-behind]
            t_join := true;
            t_jtrk := lines[t_way].trk;
          else
            t_short := true;
            t_res := true;
            if tretry then t_repark := true; else t_park := true; end;
          end;
        end;
      end;
    end;

    ----------------------------------------------------------------------------
    -- E1: order, data and the new line
    if e_valid then
      r := e_op.rec;
      if e_op.seq != 0 then
        error "order: operation applied out of arrival order";
      end;
      if e_replay then
        for c: chain_idx_t do
          if c + 1 < trackers[e_trk].count then
            trackers[e_trk].chain[c] := trackers[e_trk].chain[c + 1];
          end;
        end;
        trackers[e_trk].count := trackers[e_trk].count - 1;
        undefine trackers[e_trk].chain[trackers[e_trk].count];
      else
        undefine xreg;
      end;
      Retire(r);
      owed[r] := owed[r] - 1;

      if e_op.kind != INV then
        if isundefined(e_in.fresh) then
          error "data: operation reached nfm_exec without its line";
        end;
        if !e_in.fresh then
          error "data: operation used a stale copy of its record";
        end;
      end;

      spec := e_op.kind != EXP;
      if spec then
        Supersede(r);
      end;
      e_next.way := e_op.way;
      e_next.rec := r;
      e_next.dp := spec;
      e_next.data.fresh := true;
      e_next.data.fp := fl_state != F_IDLE & InFlight(r, true) = 0;
      e_next.pre := false;
    end;

    ----------------------------------------------------------------------------
    -- Tag stage actions; reads see the line before this cycle's write
    if t_clear then
      IssueWriteBack(lines[t_way].rec, lines[t_way].data);
      wb.flag := true;
    end;
    if t_hit then
      t_read := lines[t_way].data;
    end;
    if t_join then
      trackers[t_jtrk].chain[trackers[t_jtrk].count] := tstage;
      trackers[t_jtrk].count := trackers[t_jtrk].count + 1;
      if tstage.pre then trackers[t_jtrk].noted := true; end; -- [note-joined]
    end;
    if t_alloc then
      r := tstage.rec;
      if lines[v].state = L_VALID & lines[v].dirty then
        IssueWriteBack(lines[v].rec, lines[v].data);
      end;
      for t: trk_t do
        if !Busy(t) then new_trk := t; end;
      end;
      -- the way keeps the victim's bytes until the first write
      undefine lines[v];
      lines[v].state := L_RSV;
      lines[v].rec := r;
      lines[v].trk := new_trk;
      lines[v].dirty := false;
      lines[v].data.fresh := false;
      lines[v].data.fp := false;
      trackers[new_trk].rec := r;
      trackers[new_trk].way := v;
      trackers[new_trk].count := 1;
      trackers[new_trk].chain[0] := tstage;
      trackers[new_trk].noted := tstage.pre; -- [note-joined]
      if tstage.kind = INV then
        lines[v].dirty := true;
        trackers[new_trk].state := T_FILL;
        fillq[fillq_count] := new_trk;
        fillq_count := fillq_count + 1;
      else
        trackers[new_trk].state := T_READ;
      end;
    end;

    ----------------------------------------------------------------------------
    -- Park: a new entry goes to the tail, a repark back to the head, and a
    -- retry that leaves wakes the entry behind it
    if t_park then
      if park_count = PARK_SIZE then
        error "park: parked operation without room";
      end;
      if park_count = 0 then
        park_ready := t_short;
        park_tries := 0;
      end;
      park[park_count] := tstage;
      park_res[park_count] := t_res;
      park_count := park_count + 1;
    end;
    if t_repark then
      for p: park_idx_t do
        if PARK_SIZE - 1 - p > 0 & PARK_SIZE - 1 - p < park_count + 1 then
          park[PARK_SIZE - 1 - p] := park[PARK_SIZE - 2 - p];
          park_res[PARK_SIZE - 1 - p] := park_res[PARK_SIZE - 2 - p];
        end;
      end;
      park[0] := tstage;
      park_res[0] := t_res;
      park_count := park_count + 1;
      park_ready := t_short | twoken;
    end;
    if tretry & t_done & !t_repark then
      park_tries := 0;
      if park_count > 0 then
        park_ready := true; -- [wake-behind]
      end;
    end;
    if t_done & tstage.kind = FLS then
      if fl_way = WAY_COUNT - 1 then
        fl_state := F_WAIT;
        undefine fl_way;
      else
        fl_way := fl_way + 1;
      end;
    end;

    ----------------------------------------------------------------------------
    -- E2 writes the data array at the end of the cycle
    if t_clear then
      lines[t_way].dirty := false;
    end;
    if !isundefined(e2.way) then
      w := e2.way;
      lines[w].dirty := e2.dp | lines[w].dirty;
      lines[w].data := e2.data;
      if e2.data.fp & !lines[w].dirty then
        MarkBacking(e2.rec);
      end;
    end;

    ----------------------------------------------------------------------------
    -- X: load from the tag stage or hold; either way it snoops the write
    if t_hit then
      xreg.op := tstage;
      xreg.op.way := t_way;
      xreg.data := t_read;
      if !isundefined(e2.way) then
        if e2.way = t_way then
          xreg.data := e2.data; -- [snoop-read]
        end;
      end;
    elsif !isundefined(xreg.op.kind) & !isundefined(e2.way) then
      if e2.way = xreg.op.way then
        xreg.data := e2.data; -- [snoop-hold]
      end;
    end;
    if t_done then
      undefine tstage;
      tretry := false;
      twoken := false;
    end;
    e2 := e_next;

    ----------------------------------------------------------------------------
    -- Replay port: the tracker is freed when its last operation leaves the
    -- chain, unless an operation joined its chain in this cycle. The replay
    -- register of the RTL is not modelled, because E1 here never refuses it.
    if e_replay then
      if e_last & !(t_join & t_jtrk = e_trk) then -- [join-last]
        w := trackers[e_trk].way;
        t_freed := true;
        undefine trackers[e_trk];
        lines[w].state := L_VALID;
        undefine lines[w].trk;
        for i: fillq_idx_t do
          if i + 1 < fillq_count then fillq[i] := fillq[i + 1]; end;
        end;
        fillq_count := fillq_count - 1;
        undefine fillq[fillq_count];
      end;
    end;
    if t_freed & park_count > 0 then
      park_ready := true; -- [wake-tracker]
    end;
    if t_freed & tretry then
      twoken := true; -- [wake-tracker]
    end;

    ----------------------------------------------------------------------------
    -- Arbiter: a woken parked operation, record operations, then the
    -- flush. A record operation is taken only while the park has room.
    if isundefined(tstage.kind) & retry then
      tstage := park[0];
      tretry := true;
      for p: park_idx_t do
        if p + 1 < park_count then
          park[p] := park[p + 1];
          park_res[p] := park_res[p + 1];
        end;
      end;
      park_count := park_count - 1;
      undefine park[park_count];
      park_res[park_count] := false;
      park_ready := false;
    elsif isundefined(tstage.kind) then
      if ak = FLUSH then
        FlushPoint();
      elsif ak != FLS & park_count < PARK_SIZE -- [park-room]
            & InFlight(ar, false) < INFLIGHT_MAX then
        n := InFlight(ar, false);
        tstage.kind := ak;
        tstage.rec := ar;
        tstage.seq := n;
        tstage.pre := false;
        owed[ar] := owed[ar] + 1;
      elsif fl_state = F_WALK then
        tstage.kind := FLS;
        tstage.way := fl_way;
      end;
    end;

    ----------------------------------------------------------------------------
    -- Flush progress
    if fl_state = F_DRAIN then
      if !PreAny()
         & !(exists t: trk_t do Busy(t) & trackers[t].noted end) -- [drain-trackers]
      then
        fl_state := F_WALK;
        fl_way := 0;
      end;
    end;
    if fl_state = F_WAIT & !(!isundefined(wb.rec) & wb.flag) then
      for q: rec_t do
        if !dram[q].fp then
          error "flush: completed before a record reached DRAM";
        end;
      end;
      ClearGhosts();
      fl_state := F_IDLE;
    end;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "ownership: one line per record"
  forall w1: way_t do forall w2: way_t do
    (w1 != w2 & lines[w1].state != L_FREE & lines[w2].state != L_FREE)
    -> lines[w1].rec != lines[w2].rec
  end end;

invariant "ownership: one DRAM transaction per record"
  forall t: trk_t do
    (Busy(t) & trackers[t].state = T_READ) -> !WbHolds(trackers[t].rec)
  end;

invariant "ownership: trackers and reserved lines agree"
  (forall t: trk_t do
     Busy(t)
     -> (lines[trackers[t].way].state = L_RSV
         & lines[trackers[t].way].trk = t
         & lines[trackers[t].way].rec = trackers[t].rec)
   end)
  & (forall w: way_t do
     lines[w].state = L_RSV
     -> (Busy(lines[w].trk) & trackers[lines[w].trk].way = w)
   end);

invariant "ownership: an operation in X holds a valid line"
  !isundefined(xreg.op.kind)
  -> (lines[xreg.op.way].state = L_VALID & lines[xreg.op.way].rec = xreg.op.rec);

invariant "ownership: the write in E2 goes to its own line"
  !isundefined(e2.way)
  -> (lines[e2.way].state != L_FREE & lines[e2.way].rec = e2.rec);

invariant "data: every accepted operation is applied exactly once"
  forall r: rec_t do owed[r] = InFlight(r, false) end;

invariant "data: at rest every record is current"
  (isundefined(tstage.kind) & park_count = 0 & isundefined(xreg.op.kind) & isundefined(e2.way)
   & (forall t: trk_t do !Busy(t) end))
  -> (forall r: rec_t do OwnerFresh(r) end);

-- Situations the run must reach
cover "operation held in X by the replay port"
  !isundefined(xreg.op.kind) & fillq_count > 0;

cover "held operation behind one on its own line"
  !isundefined(xreg.op.kind) & fillq_count > 0
  & !isundefined(e2.way) & e2.way = xreg.op.way;

cover "miss parked in a full set"
  park_count > 0 & !WbHolds(park[0].rec) & (forall w: way_t do !Eligible(w) end);

cover "miss parked behind its write-back"
  park_count > 0 & WbHolds(park[0].rec);

cover "operation parked behind one of its own record"
  park_count = PARK_SIZE & park[0].rec = park[1].rec;

cover "parked miss retries and allocates"
  tretry & Allocates();

-- The tail entry's record has a valid line and no older entry, so it parked
-- as a hit
cover "hit parked while X is held"
  !isundefined(xreg.op.kind)
  & exists p: park_idx_t do
      p + 1 = park_count & !park_res[p]
      & (exists w: way_t do lines[w].state = L_VALID & lines[w].rec = park[p].rec end)
      & !(exists q: park_idx_t do q < p & park[q].rec = park[p].rec end)
    end;

cover "miss parked for want of a tracker"
  park_count > 0 & park_res[0] & !FreeTracker();

cover "parked miss retries and parks again"
  tretry & IsRecordOp(tstage) & !Cached(tstage.rec) & Stalled(tstage.rec);

cover "chain buffer full"
  ChainTotal() = CHAIN_SIZE;

cover "replay taken after X's turn"
  x_turn & fillq_count > 0 & trackers[fillq[0]].count > 0
  & isundefined(trackers[fillq[0]].fill.fresh);

cover "flush waits for a noted tracker"
  fl_state = F_DRAIN & (exists t: trk_t do Busy(t) & trackers[t].noted end);

cover "flush step meets a dirty line"
  !isundefined(tstage.kind) & tstage.kind = FLS
  & lines[tstage.way].state = L_VALID & lines[tstage.way].dirty;
