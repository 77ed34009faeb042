-- =============================================================================
-- nfm_rcache_msg.m
-- Record cache message protocol model
-- =============================================================================

-- Sizes
-- Every record maps to the one set, so three records overrun two ways.

const
  REC_COUNT     : 3;
  WAY_COUNT     : 2;
  TRACKER_COUNT : 2;
  CHAIN_SIZE    : 2;
  INFLIGHT_MAX  : 4;

type
  rec_t       : scalarset(REC_COUNT);
  trk_t       : scalarset(TRACKER_COUNT);
  way_t       : 0..WAY_COUNT-1;
  seq_t       : 0..INFLIGHT_MAX-1;
  count_t     : 0..INFLIGHT_MAX;
  chain_idx_t : 0..CHAIN_SIZE-1;
  chain_cnt_t : 0..CHAIN_SIZE;

  -- EXP_RST also stands for an export and a timeout check, which take the
  -- same path with a claim that keeps the line
  kind_t : enum { UPD, EXP_RST, INV };

  -- seq counts the older operations of the same record still in flight
  op_t : record
    kind : kind_t;
    rec  : rec_t;
    seq  : seq_t;
    pre  : boolean;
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

  trk_state_t : enum { T_WAIT_B, T_READ, T_FILL };

  tracker_t : record
    state : trk_state_t;
    rec   : rec_t;
    way   : way_t;
    count : chain_cnt_t;
    chain : array[chain_idx_t] of op_t;
    noted : boolean;
  end;

  copy_t : record
    rec  : rec_t;
    data : data_t;
  end;

  wb_t : record
    rec  : rec_t;
    data : data_t;
    flag : boolean;
  end;

  flush_state_t : enum { F_IDLE, F_DRAIN, F_WALK, F_WAIT };

var
  -- operation at the tag stage
  tag      : op_t;
  draining : boolean;

  -- cache
  lines    : array[way_t] of line_t;
  trackers : array[trk_t] of tracker_t;
  wb       : wb_t;

  -- DRAM and its channels
  dram     : array[rec_t] of data_t;
  rd_req   : array[trk_t] of rec_t;
  rd_rsp   : array[trk_t] of copy_t;
  wr_req   : copy_t;
  wr_rsp   : rec_t;

  -- export ring entry waiting for the host
  ring     : boolean;

  -- flush
  fl_state : flush_state_t;
  fl_way   : way_t;

  -- ghost: operations accepted by the arbiter and not yet applied
  owed     : array[rec_t] of count_t;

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

function InFlight(r: rec_t; pre_only: boolean): count_t;
var n: count_t;
begin
  n := 0;
  if !isundefined(tag.kind) then
    if tag.rec = r & (tag.pre | !pre_only) then n := n + 1; end;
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
  return exists r: rec_t do InFlight(r, true) > 0 end;
end;

function WbHolds(r: rec_t): boolean;
begin
  return !isundefined(wb.rec) & wb.rec = r;
end;

function Cached(r: rec_t): boolean;
begin
  return exists w: way_t do lines[w].state != L_FREE & lines[w].rec = r end;
end;

function OwnerFresh(r: rec_t): boolean;
begin
  for w: way_t do
    if lines[w].state != L_FREE & lines[w].rec = r then
      if !isundefined(lines[w].data.fresh) then
        return lines[w].data.fresh;
      end;
    end;
  end;
  if WbHolds(r) then
    return wb.data.fresh;
  end;
  return dram[r].fresh;
end;

function Quiescent(): boolean;
begin
  return isundefined(tag.kind)
       & (forall t: trk_t do !Busy(t) end)
       & isundefined(wb.rec)
       & isundefined(wr_rsp)
       & !ring
       & fl_state = F_IDLE;
end;

-- =============================================================================
-- Actions
-- =============================================================================

-- Age the other operations of a record by one position
procedure Retire(r: rec_t);
begin
  if !isundefined(tag.kind) then
    if tag.rec = r then
      assert tag.seq > 0 "order: younger operation ahead of an older one";
      tag.seq := tag.seq - 1;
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
    if !isundefined(wr_req.rec) then
      wr_req.data.fp := true;
    else
      dram[r].fp := true;
    end;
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
  if WbHolds(r) then wb.data.fresh := false; end;
  if !isundefined(wr_req.rec) then
    if wr_req.rec = r then wr_req.data.fresh := false; end;
  end;
  for t: trk_t do
    if !isundefined(rd_rsp[t].rec) then
      if rd_rsp[t].rec = r then rd_rsp[t].data.fresh := false; end;
    end;
  end;
  dram[r].fresh := false;
end;

-- nfm_exec applies one operation to the line of way w. An export claims a
-- credit from nfm_out, which grants it while its ring has space.
procedure Execute(o: op_t; w: way_t);
var granted : boolean;
    dp      : boolean;
    spec    : boolean;
    r       : rec_t;
    done    : boolean;
begin
  r := o.rec;

  -- order
  if o.seq != 0 then
    error "order: operation applied out of arrival order";
  end;
  Retire(r);
  owed[r] := owed[r] - 1;

  -- data
  if o.kind != INV then
    if isundefined(lines[w].data.fresh) then
      error "data: operation reached nfm_exec without its line";
    end;
    if !lines[w].data.fresh then
      error "data: operation used a stale copy of its record";
    end;
  end;

  -- export credit
  granted := false;
  if o.kind = EXP_RST then
    granted := !ring;
    if granted then ring := true; end;
  end;

  -- datapath: does the line take a new value
  switch o.kind
  case UPD, INV:
    dp := true;
  case EXP_RST:
    dp := true;
    if !granted then dp := false; end; -- [credit]
  endswitch;

  -- specification
  switch o.kind
  case UPD, INV:
    spec := true;
  case EXP_RST:
    spec := granted;
  endswitch;

  -- line write
  if spec then
    Supersede(r);
  end;
  if dp then
    lines[w].dirty := true;
  end;
  lines[w].data.fresh := dp = spec;
  done := fl_state != F_IDLE & InFlight(r, true) = 0;
  lines[w].data.fp := done;
  if done & !lines[w].dirty then
    MarkBacking(r);
  end;
end;

procedure IssueWriteBack(r: rec_t; d: data_t);
begin
  if !isundefined(wb.rec) | !isundefined(wr_req.rec) then
    error "ownership: write-back buffer overrun";
  end;
  wb.rec := r;
  wb.data := d;
  wb.flag := fl_state = F_DRAIN | fl_state = F_WALK; -- [flag-new]
  wr_req.rec := r;
  wr_req.data := d;
end;

-- Flush point: note the operations and trackers in flight, and mark the
-- copies that already hold everything accepted
procedure FlushPoint();
begin
  if !isundefined(tag.kind) then
    tag.pre := true;
  end;
  for t: trk_t do
    if Busy(t) then
      trackers[t].noted := true;
      for c: chain_idx_t do
        if c < trackers[t].count then trackers[t].chain[c].pre := true; end;
      end;
    end;
  end;
  for r: rec_t do
    if InFlight(r, true) = 0 then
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
  if !isundefined(wr_req.rec) then wr_req.data.fp := false; end;
  for t: trk_t do
    if !isundefined(rd_rsp[t].rec) then rd_rsp[t].data.fp := false; end;
    if Busy(t) then
      trackers[t].noted := false;
      for c: chain_idx_t do
        if c < trackers[t].count then trackers[t].chain[c].pre := false; end;
      end;
    end;
  end;
  if !isundefined(tag.kind) then tag.pre := false; end;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "empty cache"
begin
  undefine tag;
  draining := false;
  for w: way_t do
    undefine lines[w];
    lines[w].state := L_FREE;
  end;
  undefine trackers;
  undefine wb;
  for r: rec_t do
    dram[r].fresh := true;
    dram[r].fp := false;
    owed[r] := 0;
  end;
  undefine rd_req;
  undefine rd_rsp;
  undefine wr_req;
  undefine wr_rsp;
  ring := false;
  fl_state := F_IDLE;
  undefine fl_way;
end;

-- =============================================================================
-- Sources
-- =============================================================================

ruleset k: kind_t; r: rec_t do
  rule "arbiter grant"
    isundefined(tag.kind) & !draining
  ==>
  var n: count_t;
  begin
    n := InFlight(r, false);
    tag.kind := k;
    tag.rec := r;
    tag.seq := n;
    tag.pre := false;
    owed[r] := owed[r] + 1;
  end;
end;

rule "flush request"
  fl_state = F_IDLE & !draining
==>
begin
  FlushPoint();
end;

rule "export ring drained"
  ring
==>
begin
  ring := false;
end;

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

-- =============================================================================
-- Tag stage
-- =============================================================================

ruleset w: way_t do
  rule "tag hit"
    !isundefined(tag.kind)
    & lines[w].state = L_VALID & lines[w].rec = tag.rec
  ==>
  var o: op_t;
  begin
    o := tag;
    undefine tag;
    Execute(o, w);
  end;

  rule "tag join chain"
    !isundefined(tag.kind)
    & lines[w].state = L_RSV & lines[w].rec = tag.rec
    & ChainTotal() < CHAIN_SIZE
  ==>
  var t: trk_t;
  begin
    t := lines[w].trk;
    trackers[t].chain[trackers[t].count] := tag;
    trackers[t].count := trackers[t].count + 1;
    if tag.pre then trackers[t].noted := true; end; -- [note-joined]
    undefine tag;
  end;
end;

-- A miss takes a free tracker and a victim way without a tracker, or it
-- waits here while fills, replays and write-backs drain
ruleset v: way_t; t: trk_t do
  rule "tag miss"
    !isundefined(tag.kind)
    & !Cached(tag.rec)
    & !Busy(t)
    & lines[v].state != L_RSV -- [victim-no-tracker]
    & ChainTotal() < CHAIN_SIZE
    & !(lines[v].state = L_VALID & lines[v].dirty & !isundefined(wb.rec))
  ==>
  var r: rec_t;
  begin
    r := tag.rec;

    -- victim
    if lines[v].state = L_VALID & lines[v].dirty then
      IssueWriteBack(lines[v].rec, lines[v].data);
    end;
    undefine lines[v];
    lines[v].state := L_RSV;
    lines[v].rec := r;
    lines[v].trk := t;
    lines[v].dirty := false;

    -- tracker
    trackers[t].rec := r;
    trackers[t].way := v;
    trackers[t].count := 1;
    trackers[t].chain[0] := tag;
    trackers[t].noted := false;
    if tag.pre then trackers[t].noted := true; end; -- [note-joined]
    if tag.kind = INV then
      lines[v].dirty := true;
      trackers[t].state := T_FILL;
    elsif WbHolds(r) then -- [wait-b]
      trackers[t].state := T_WAIT_B; -- [wait-b]
    else
      trackers[t].state := T_READ;
      rd_req[t] := r;
    end;
    undefine tag;
  end;
end;

-- =============================================================================
-- DRAM
-- =============================================================================

ruleset t: trk_t do
  rule "DRAM read"
    !isundefined(rd_req[t])
  ==>
  begin
    rd_rsp[t].rec := rd_req[t];
    rd_rsp[t].data := dram[rd_req[t]];
    undefine rd_req[t];
  end;
end;

rule "DRAM write"
  !isundefined(wr_req.rec)
==>
begin
  if !isundefined(wr_rsp) then
    error "ownership: B channel overrun";
  end;
  dram[wr_req.rec] := wr_req.data;
  wr_rsp := wr_req.rec;
  undefine wr_req;
end;

-- =============================================================================
-- Fills, write-back responses and replay
-- =============================================================================

ruleset t: trk_t do
  rule "fill"
    !isundefined(rd_rsp[t].rec)
  ==>
  var w: way_t;
  begin
    if !Busy(t) then
      error "message: fill for a free tracker";
    end;
    if trackers[t].state != T_READ | trackers[t].rec != rd_rsp[t].rec then
      error "message: fill that its tracker does not expect";
    end;
    w := trackers[t].way;
    if lines[w].state != L_RSV | lines[w].trk != t | lines[w].rec != rd_rsp[t].rec then
      error "message: fill for a line its tracker does not hold";
    end;
    lines[w].data := rd_rsp[t].data;
    trackers[t].state := T_FILL;
    undefine rd_rsp[t];
  end;
end;

rule "B response"
  !isundefined(wr_rsp)
==>
var r: rec_t;
begin
  r := wr_rsp;
  undefine wr_rsp;
  if !WbHolds(r) then
    error "message: B response that the write-back buffer does not expect";
  end;
  undefine wb;
  for t: trk_t do
    if Busy(t) then
      if trackers[t].state = T_WAIT_B & trackers[t].rec = r then
        trackers[t].state := T_READ;
        rd_req[t] := r;
      end;
    end;
  end;
end;

-- The replay port takes the head of the chain. The tracker is freed when
-- its last chained operation enters nfm_exec.
ruleset t: trk_t; c: chain_idx_t do
  rule "replay"
    Busy(t)
    & trackers[t].state = T_FILL -- [replay-port]
    & c = 0 -- [replay-order]
    & c < trackers[t].count
  ==>
  var o: op_t;
      w: way_t;
  begin
    o := trackers[t].chain[c];
    w := trackers[t].way;
    for i: chain_idx_t do
      if i >= c & i + 1 < trackers[t].count then
        trackers[t].chain[i] := trackers[t].chain[i + 1];
      end;
    end;
    trackers[t].count := trackers[t].count - 1;
    undefine trackers[t].chain[trackers[t].count];
    if trackers[t].count = 0 then
      undefine trackers[t];
      lines[w].state := L_VALID;
      undefine lines[w].trk;
    end;
    Execute(o, w);
  end;
end;

-- =============================================================================
-- Flush
-- =============================================================================

rule "flush drained"
  fl_state = F_DRAIN
  & !PreAny()
  & !(exists t: trk_t do Busy(t) & trackers[t].noted end) -- [drain-trackers]
==>
begin
  fl_state := F_WALK;
  fl_way := 0;
end;

rule "flush step"
  fl_state = F_WALK
  & !(lines[fl_way].state = L_VALID & lines[fl_way].dirty & !isundefined(wb.rec))
==>
begin
  if lines[fl_way].state = L_VALID & lines[fl_way].dirty then
    IssueWriteBack(lines[fl_way].rec, lines[fl_way].data);
    wb.flag := true;
    lines[fl_way].dirty := false;
  end;
  if fl_way = WAY_COUNT - 1 then
    fl_state := F_WAIT;
    undefine fl_way;
  else
    fl_way := fl_way + 1;
  end;
end;

rule "flush complete"
  fl_state = F_WAIT
  & !(!isundefined(wb.rec) & wb.flag)
==>
begin
  for r: rec_t do
    if !dram[r].fp then
      error "flush: completed before a record reached DRAM";
    end;
  end;
  ClearGhosts();
  fl_state := F_IDLE;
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
    (!isundefined(rd_req[t]) -> !WbHolds(rd_req[t]))
    & (!isundefined(rd_rsp[t].rec) -> !WbHolds(rd_rsp[t].rec))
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

invariant "ownership: a clean line equals its lower copy"
  forall w: way_t do
    (lines[w].state != L_FREE & !isundefined(lines[w].data.fresh) & !lines[w].dirty)
    -> (WbHolds(lines[w].rec) -> wb.data = lines[w].data)
       & (!WbHolds(lines[w].rec) -> dram[lines[w].rec] = lines[w].data)
  end;

invariant "data: every accepted operation is applied exactly once"
  forall r: rec_t do owed[r] = InFlight(r, false) end;

invariant "data: the owning copy holds every applied operation"
  forall r: rec_t do
    OwnerFresh(r)
  end;

-- Situations the run must reach
cover "miss waits for a B response"
  exists t: trk_t do Busy(t) & trackers[t].state = T_WAIT_B end;

cover "miss waits in a full set"
  !isundefined(tag.kind) & !Cached(tag.rec)
  & (forall w: way_t do lines[w].state = L_RSV end);

cover "chain buffer full"
  ChainTotal() = CHAIN_SIZE;

cover "invalidate allocates without a fetch"
  exists t: trk_t do
    Busy(t) & trackers[t].state = T_FILL & isundefined(lines[trackers[t].way].data.fresh)
  end;

cover "export meets a full ring"
  ring & !isundefined(tag.kind) & tag.kind = EXP_RST & Cached(tag.rec);

cover "flush waits for a noted tracker"
  fl_state = F_DRAIN & (exists t: trk_t do Busy(t) & trackers[t].noted end);

cover "flush waits for its write-back"
  fl_state = F_WAIT & !isundefined(wb.rec) & wb.flag;
