-- Load-store queue ordering pipeline

const
  CTX_COUNT: 2;
  LINE_COUNT: 2;
  SORT_DEPTH: 2;
  READ_TRACKERS: 3;
  READ_MIN: 1;
  READ_CAP: 1;
  EARLY_RESERVE: 1;
  WRITE_TRACKERS: 2;
  WRITE_MIN: 1;
  WRITE_CAP: 0;
  SLOT_COUNT: 4;
  SLOT_MIN: 2;
  SLOT_CAP: 0;
  STAGING: 2;
  INS_COUNT: 3;

type
  Ctx: 0..CTX_COUNT-1;
  Line: 0..LINE_COUNT-1;
  Stage: 0..SORT_DEPTH-1;
  ReadId: 0..READ_TRACKERS-1;
  ReadPick: 0..READ_TRACKERS;
  WriteId: 0..WRITE_TRACKERS-1;
  WritePick: 0..WRITE_TRACKERS;
  WriteCount: 0..WRITE_TRACKERS;
  SlotId: 0..SLOT_COUNT-1;
  Ins: 0..INS_COUNT-1;
  InsCount: 0..INS_COUNT;
  CtxPick: 0..CTX_COUNT;
  Elem: 0..1;
  Value: 0..3;

  -- Context 0 runs a scatter, a gather and an early unit-stride load.
  -- Context 1 runs a unit-stride store and an early load of its line.
  Kind: enum {Scatter, Gather, UnitLoad, UnitStore, Empty};
  LoadReq: enum {Gather0, Gather1, Unit0, Unit1};
  StoreReq: enum {Scatter0, Scatter1, Unit1Store};

  LoadPhase: enum {LoadIdle, LoadSorting, LoadBuffered, LoadReading, LoadReturned, LoadDone};
  StorePhase: enum {StoreIdle, StoreSorting, StoreBuffered, StoreFlying, StoreAcked};

  LoadState: record
    phase: LoadPhase;
    stage: Stage;
    tracker: ReadId;
  end;

  StoreState: record
    phase: StorePhase;
    stage: Stage;
    tracker: WriteId;
  end;

  ReadTracker: record
    busy: boolean;
    req: LoadReq;
    returned: boolean;
    data: Value;
  end;

  WriteTracker: record
    busy: boolean;
    req: StoreReq;
    staged: boolean;
    sent: boolean;
  end;

  Slot: record
    busy: boolean;
    ctx: Ctx;
    ins: Ins;
  end;

  Machine: record
    scatter_line: array[Elem] of Line;
    gather_line: array[Elem] of Line;
    renamed: array[Ctx] of InsCount;
    head: array[Ctx] of InsCount;
    load: array[LoadReq] of LoadState;
    store: array[StoreReq] of StoreState;
    scatter_sorted: 0..2;
    scatter_low: Line;
    scatter_high: Line;
    scatter_read: 0..2;
    gather_sent: 0..2;
    sort_store_first: boolean;
    ar_turn: Ctx;
    aw_turn: Ctx;
    read: array[ReadId] of ReadTracker;
    write: array[WriteId] of WriteTracker;
    aw_order: array[WriteId] of WriteId;
    aw_count: WriteCount;
    slot: array[SlotId] of Slot;
    memory: array[Ctx] of array[Line] of Value;
  end;

var
  now: Machine;
  idle: boolean;

-- Program and request tables

function KindOf(c: Ctx; i: Ins): Kind;
begin
  if c = 0 then
    switch i
    case 0: return Scatter;
    case 1: return Gather;
    else return UnitLoad;
    endswitch;
  else
    switch i
    case 0: return UnitStore;
    case 1: return UnitLoad;
    else return Empty;
    endswitch;
  endif;
end;

function ProgramLength(c: Ctx): InsCount;
begin
  if c = 0 then return 3; else return 2; endif;
end;

function LoadCtx(r: LoadReq): Ctx;
begin
  if r = Unit1 then return 1; else return 0; endif;
end;

function LoadIns(r: LoadReq): Ins;
begin
  switch r
  case Gather0, Gather1: return 1;
  case Unit0: return 2;
  else return 1;
  endswitch;
end;

function LoadLine(m: Machine; r: LoadReq): Line;
begin
  switch r
  case Gather0: return m.gather_line[0];
  case Gather1: return m.gather_line[1];
  case Unit0: return 0;
  else return 1;
  endswitch;
end;

function StoreCtx(w: StoreReq): Ctx;
begin
  if w = Unit1Store then return 1; else return 0; endif;
end;

function StoreLine(m: Machine; w: StoreReq): Line;
begin
  switch w
  case Scatter0: return m.scatter_line[0];
  case Scatter1: return m.scatter_line[1];
  else return 1;
  endswitch;
end;

function StoreValue(w: StoreReq): Value;
begin
  switch w
  case Scatter0: return 1;
  case Scatter1: return 2;
  else return 3;
  endswitch;
end;

function Dispatched(m: Machine; c: Ctx; i: Ins): boolean;
begin
  return m.renamed[c] > i;
end;

-- Store progress

function StoreFinished(m: Machine; c: Ctx): boolean;
begin
  return forall w: StoreReq do
           StoreCtx(w) != c | m.store[w].phase = StoreAcked
         endforall;
end;

-- Last older write of a line, highest element last
function Expected(m: Machine; c: Ctx; l: Line): Value;
var
  result: Value;
begin
  result := 0;
  for w: StoreReq do
    if StoreCtx(w) = c & StoreLine(m, w) = l then result := StoreValue(w); endif;
  end;
  return result;
end;

-- The older store's range as the queue knows it
function OrderClear(m: Machine; r: LoadReq): boolean;
var
  l: Line;
begin
  l := LoadLine(m, r);
  if LoadCtx(r) = 0 then
    return StoreFinished(m, 0) |
           (m.scatter_sorted = 2 & (l < m.scatter_low | l > m.scatter_high));
  else
    return StoreFinished(m, 1);
  endif;
end;

-- Tracker and slot accounting

function ReadHeld(m: Machine; c: Ctx): 0..READ_TRACKERS;
var
  n: 0..READ_TRACKERS;
begin
  n := 0;
  for t: ReadId do
    if m.read[t].busy & LoadCtx(m.read[t].req) = c then n := n + 1; endif;
  end;
  return n;
end;

function ReadAvailable(m: Machine; c: Ctx): -READ_TRACKERS..READ_TRACKERS;
var
  free: -READ_TRACKERS..READ_TRACKERS;
  limit: -READ_TRACKERS..READ_TRACKERS;
begin
  free := 0;
  for t: ReadId do
    if !m.read[t].busy then free := free + 1; endif;
  end;
  for d: Ctx do
    if d != c & ReadHeld(m, d) < READ_MIN then
      free := free - (READ_MIN - ReadHeld(m, d));
    endif;
  end;
  limit := READ_MIN + READ_CAP - ReadHeld(m, c);
  if limit < free then return limit; else return free; endif;
end;

function WriteHeld(m: Machine; c: Ctx): WriteCount;
var
  n: WriteCount;
begin
  n := 0;
  for t: WriteId do
    if m.write[t].busy & StoreCtx(m.write[t].req) = c then n := n + 1; endif;
  end;
  return n;
end;

function WriteAvailable(m: Machine; c: Ctx): -WRITE_TRACKERS..WRITE_TRACKERS;
var
  free: -WRITE_TRACKERS..WRITE_TRACKERS;
  limit: -WRITE_TRACKERS..WRITE_TRACKERS;
begin
  free := 0;
  for t: WriteId do
    if !m.write[t].busy then free := free + 1; endif;
  end;
  for d: Ctx do
    if d != c & WriteHeld(m, d) < WRITE_MIN then
      free := free - (WRITE_MIN - WriteHeld(m, d));
    endif;
  end;
  limit := WRITE_MIN + WRITE_CAP - WriteHeld(m, c);
  if limit < free then return limit; else return free; endif;
end;

function SlotsHeld(m: Machine; c: Ctx): 0..SLOT_COUNT;
var
  n: 0..SLOT_COUNT;
begin
  n := 0;
  for s: SlotId do
    if m.slot[s].busy & m.slot[s].ctx = c then n := n + 1; endif;
  end;
  return n;
end;

function SlotsNeeded(c: Ctx; i: Ins): 0..2;
begin
  switch KindOf(c, i)
  case Scatter: return 2;
  case UnitStore: return 1;
  else return 0;
  endswitch;
end;

function SlotsAvailable(m: Machine; c: Ctx): -SLOT_COUNT..SLOT_COUNT;
var
  free: -SLOT_COUNT..SLOT_COUNT;
  limit: -SLOT_COUNT..SLOT_COUNT;
begin
  free := 0;
  for s: SlotId do
    if !m.slot[s].busy then free := free + 1; endif;
  end;
  for d: Ctx do
    if d != c & SlotsHeld(m, d) < SLOT_MIN then
      free := free - (SLOT_MIN - SlotsHeld(m, d));
    endif;
  end;
  limit := SLOT_MIN + SLOT_CAP - SlotsHeld(m, c);
  if limit < free then return limit; else return free; endif;
end;

-- Request candidates

function LoadGroupWaiting(m: Machine; c: Ctx): boolean;
begin
  return exists r: LoadReq do
           LoadCtx(r) = c &
           (m.load[r].phase = LoadSorting | m.load[r].phase = LoadBuffered)
         endexists;
end;

function StoreGroupWaiting(m: Machine; c: Ctx): boolean;
begin
  return exists w: StoreReq do
           StoreCtx(w) = c &
           (m.store[w].phase = StoreSorting | m.store[w].phase = StoreBuffered)
         endexists;
end;

function ReadCandidate(m: Machine; r: LoadReq; dispatched: boolean): boolean;
var
  c: Ctx;
  i: Ins;
begin
  c := LoadCtx(r);
  i := LoadIns(r);
  if !OrderClear(m, r) then return false; endif;
  if dispatched then
    return Dispatched(m, c, i) & ReadAvailable(m, c) >= 1 &
           (m.load[r].phase = LoadBuffered |
            (KindOf(c, i) = UnitLoad & m.load[r].phase = LoadIdle));
  else
    return !Dispatched(m, c, i) & KindOf(c, i) = UnitLoad &
           m.load[r].phase = LoadIdle &
           ReadAvailable(m, c) >= 1 + EARLY_RESERVE;
  endif;
end;

-- Dispatched requests win over early ones of the same context
function ReadChoice(m: Machine; c: Ctx; var r: LoadReq): boolean;
begin
  for q: LoadReq do
    if LoadCtx(q) = c & ReadCandidate(m, q, true) then r := q; return true; endif;
  end;
  for q: LoadReq do
    if LoadCtx(q) = c & ReadCandidate(m, q, false) then r := q; return true; endif;
  end;
  return false;
end;

-- A burst waits while an earlier write of its context to the line has no B
function WriteCandidate(m: Machine; c: Ctx; var w: StoreReq): boolean;
begin
  for q: StoreReq do
    if StoreCtx(q) = c & m.store[q].phase = StoreBuffered &
       WriteAvailable(m, c) >= 1 &
       !exists p: StoreReq do
          StoreCtx(p) = c & p != q & m.store[p].phase = StoreFlying &
          StoreLine(m, p) = StoreLine(m, q)
        endexists then
      w := q;
      return true;
    endif;
  end;
  return false;
end;

function Complete(m: Machine; c: Ctx; i: Ins): boolean;
begin
  switch KindOf(c, i)
  case Scatter, UnitStore:
    return Dispatched(m, c, i);
  case Gather:
    return m.load[Gather0].phase = LoadDone & m.load[Gather1].phase = LoadDone;
  case UnitLoad:
    if c = 0 then
      return m.load[Unit0].phase = LoadDone;
    else
      return m.load[Unit1].phase = LoadDone;
    endif;
  else
    return false;
  endswitch;
end;

function AllDone(m: Machine): boolean;
begin
  return (forall c: Ctx do m.head[c] = ProgramLength(c) & StoreFinished(m, c) endforall) &
         (forall t: ReadId do !m.read[t].busy endforall);
end;

-- Start from every pair of scatter and gather indices

ruleset s0: Line; s1: Line; g0: Line; g1: Line do
  startstate "indices"
    undefine now;
    idle := false;
    now.scatter_line[0] := s0;
    now.scatter_line[1] := s1;
    now.gather_line[0] := g0;
    now.gather_line[1] := g1;
    for c: Ctx do
      now.renamed[c] := 0;
      now.head[c] := 0;
      for l: Line do now.memory[c][l] := 0; end;
    end;
    for r: LoadReq do now.load[r].phase := LoadIdle; end;
    for w: StoreReq do now.store[w].phase := StoreIdle; end;
    now.scatter_sorted := 0;
    now.scatter_read := 0;
    now.gather_sent := 0;
    now.sort_store_first := true;
    now.ar_turn := 0;
    now.aw_turn := 0;
    for t: ReadId do now.read[t].busy := false; end;
    for t: WriteId do now.write[t].busy := false; end;
    now.aw_count := 0;
    for s: SlotId do now.slot[s].busy := false; end;
  end;
end;

-- One clock cycle. The memory picks at most one R and one B, and rename
-- picks at most one context. Every decision reads the registers as they
-- were at the start of the cycle.

ruleset rpick: ReadPick; bpick: WritePick; npick: CtxPick do
  rule "cycle"
    !AllDone(now) &
    (rpick = READ_TRACKERS |
       (now.read[rpick].busy & !now.read[rpick].returned)) &
    (bpick = WRITE_TRACKERS |
       (now.write[bpick].busy & now.write[bpick].sent)) &
    (npick = CTX_COUNT |
       (now.renamed[npick] < ProgramLength(npick) &
        SlotsAvailable(now, npick) >= SlotsNeeded(npick, now.renamed[npick])))
  ==>
  var
    m: Machine;
    n: Machine;
    r: LoadReq;
    w: StoreReq;
    want: array[Ctx] of boolean;
    pick: array[Ctx] of LoadReq;
    wpick: array[Ctx] of StoreReq;
    c: Ctx;
    t: 0..READ_TRACKERS;
    u: 0..WRITE_TRACKERS;
    k: 0..SLOT_COUNT;
    staged: 0..STAGING;
    store_ready: boolean;
    load_ready: boolean;
    moved: boolean;
  begin
    m := now;
    n := now;

    -- Take a B and write memory
    if bpick != WRITE_TRACKERS then
      w := m.write[bpick].req;
      n.memory[StoreCtx(w)][StoreLine(m, w)] := StoreValue(w);
      n.store[w].phase := StoreAcked;
      undefine n.store[w].tracker;
      undefine n.store[w].stage;
      undefine n.write[bpick];
      n.write[bpick].busy := false;
    endif;

    -- Take an R into its tracker buffer
    if rpick != READ_TRACKERS then
      r := m.read[rpick].req;
      if m.load[r].phase != LoadReading | m.load[r].tracker != rpick then
        error "R response that the tracker does not expect";
      endif;
      n.read[rpick].returned := true;
      n.read[rpick].data := m.memory[LoadCtx(r)][LoadLine(m, r)];
      n.load[r].phase := LoadReturned;
    endif;

    -- Move one returned line of a dispatched micro-op to the lanes
    moved := false;
    for q: ReadId do
      if !moved & m.read[q].busy & m.read[q].returned &
         Dispatched(m, LoadCtx(m.read[q].req), LoadIns(m.read[q].req)) then
        r := m.read[q].req;
        assert m.read[q].data = Expected(m, LoadCtx(r), LoadLine(m, r))
          "load returns the latest older store of its context";
        n.load[r].phase := LoadDone;
        undefine n.load[r].tracker;
        undefine n.read[q];
        n.read[q].busy := false;
        moved := true;
      endif;
    end;

    -- Send the W beat of the oldest staged burst
    if m.aw_count > 0 & m.write[m.aw_order[0]].staged then
      n.write[m.aw_order[0]].sent := true;
      n.write[m.aw_order[0]].staged := false;
      for j: WriteId do
        if j + 1 < m.aw_count then
          n.aw_order[j] := m.aw_order[j + 1];
        endif;
      end;
      undefine n.aw_order[m.aw_count - 1];
      n.aw_count := m.aw_count - 1;
    endif;

    -- Fill a free staging buffer in AW order
    staged := 0;
    for j: WriteId do
      if j < m.aw_count & m.write[m.aw_order[j]].staged then staged := staged + 1; endif;
    end;
    if staged < STAGING then
      moved := false;
      for j: WriteId do
        if !moved & j < m.aw_count & !m.write[m.aw_order[j]].staged then
          n.write[m.aw_order[j]].staged := true;
          moved := true;
        endif;
      end;
    endif;

    -- Issue one AW, taking the write tracker as it goes
    for d: Ctx do want[d] := WriteCandidate(m, d, wpick[d]); end;
    if want[0] | want[1] then
      if want[m.aw_turn] then c := m.aw_turn; else c := 1 - m.aw_turn; endif;
      if want[0] & want[1] then n.aw_turn := 1 - m.aw_turn; endif;
      w := wpick[c];
      u := WRITE_TRACKERS;
      for j: WriteId do
        if u = WRITE_TRACKERS & !m.write[j].busy then u := j; endif;
      end;
      assert u != WRITE_TRACKERS "write tracker available";
      n.write[u].busy := true;
      n.write[u].req := w;
      n.write[u].staged := false;
      n.write[u].sent := false;
      n.store[w].phase := StoreFlying;
      n.store[w].tracker := u;
      n.aw_order[n.aw_count] := u;
      n.aw_count := n.aw_count + 1;
    endif;

    -- Issue one AR, taking the read tracker as it goes
    for d: Ctx do want[d] := ReadChoice(m, d, pick[d]); end;
    if want[0] | want[1] then
      if want[m.ar_turn] then c := m.ar_turn; else c := 1 - m.ar_turn; endif;
      if want[0] & want[1] then n.ar_turn := 1 - m.ar_turn; endif;
      r := pick[c];
      t := READ_TRACKERS;
      for j: ReadId do
        if t = READ_TRACKERS & !m.read[j].busy then t := j; endif;
      end;
      assert t != READ_TRACKERS "read tracker available";
      n.read[t].busy := true;
      n.read[t].req := r;
      n.read[t].returned := false;
      n.load[r].phase := LoadReading;
      n.load[r].tracker := t;
    endif;

    -- Advance the sorter into the load and store buffers
    for q: LoadReq do
      if m.load[q].phase = LoadSorting then
        if m.load[q].stage = SORT_DEPTH - 1 then
          if exists p: LoadReq do
               LoadCtx(p) = LoadCtx(q) & m.load[p].phase = LoadBuffered
             endexists then
            error "sorted load group with no buffer to wait in";
          endif;
          n.load[q].phase := LoadBuffered;
          undefine n.load[q].stage;
        else
          n.load[q].stage := m.load[q].stage + 1;
        endif;
      endif;
    end;
    for q: StoreReq do
      if m.store[q].phase = StoreSorting then
        if m.store[q].stage = SORT_DEPTH - 1 then
          if exists p: StoreReq do
               StoreCtx(p) = StoreCtx(q) & m.store[p].phase = StoreBuffered
             endexists then
            error "sorted store group with no buffer to wait in";
          endif;
          n.store[q].phase := StoreBuffered;
          undefine n.store[q].stage;
          if m.scatter_sorted = 0 then
            n.scatter_low := StoreLine(m, q);
            n.scatter_high := StoreLine(m, q);
          else
            if StoreLine(m, q) < m.scatter_low then n.scatter_low := StoreLine(m, q); endif;
            if StoreLine(m, q) > m.scatter_high then n.scatter_high := StoreLine(m, q); endif;
          endif;
          n.scatter_sorted := m.scatter_sorted + 1;
        else
          n.store[q].stage := m.store[q].stage + 1;
        endif;
      endif;
    end;

    -- Admit one group into the sorter, only with room behind it
    store_ready := m.head[0] > 0 & m.scatter_read < 2 & !StoreGroupWaiting(m, 0);
    load_ready := Dispatched(m, 0, 1) & m.gather_sent < 2 & !LoadGroupWaiting(m, 0);
    if store_ready & load_ready then
      n.sort_store_first := !m.sort_store_first;
    endif;
    if store_ready & (m.sort_store_first | !load_ready) then
      if m.scatter_read = 0 then w := Scatter0; else w := Scatter1; endif;
      n.store[w].phase := StoreSorting;
      n.store[w].stage := 0;
      n.scatter_read := m.scatter_read + 1;
      if m.scatter_read = 1 then
        for s: SlotId do
          if m.slot[s].busy & m.slot[s].ctx = 0 & m.slot[s].ins = 0 then
            undefine n.slot[s];
            n.slot[s].busy := false;
          endif;
        end;
      endif;
    elsif load_ready then
      if m.gather_sent = 0 then r := Gather0; else r := Gather1; endif;
      n.load[r].phase := LoadSorting;
      n.load[r].stage := 0;
      n.gather_sent := m.gather_sent + 1;
    endif;

    -- Cut the committed unit-stride store into its burst
    if m.head[1] > 0 & m.store[Unit1Store].phase = StoreIdle &
       !StoreGroupWaiting(m, 1) then
      n.store[Unit1Store].phase := StoreBuffered;
      for s: SlotId do
        if m.slot[s].busy & m.slot[s].ctx = 1 & m.slot[s].ins = 0 then
          undefine n.slot[s];
          n.slot[s].busy := false;
        endif;
      end;
    endif;

    -- Rename one micro-op with its store data slots
    if npick != CTX_COUNT then
      c := npick;
      k := SlotsNeeded(c, m.renamed[c]);
      for s: SlotId do
        if k > 0 & !m.slot[s].busy then
          n.slot[s].busy := true;
          n.slot[s].ctx := c;
          n.slot[s].ins := m.renamed[c];
          k := k - 1;
        endif;
      end;
      n.renamed[c] := m.renamed[c] + 1;
    endif;

    -- Commit in order
    for d: Ctx do
      if m.head[d] < ProgramLength(d) & Complete(m, d, m.head[d]) then
        n.head[d] := m.head[d] + 1;
      endif;
    end;

    now := n;
  end;
end;

-- Properties

invariant "read tracker owned by the request it serves"
  forall t: ReadId do
    !now.read[t].busy |
    ((now.load[now.read[t].req].phase = LoadReading |
      now.load[now.read[t].req].phase = LoadReturned) &
     now.load[now.read[t].req].tracker = t &
     now.read[t].returned = (now.load[now.read[t].req].phase = LoadReturned))
  endforall &
  forall r: LoadReq do
    (now.load[r].phase != LoadReading & now.load[r].phase != LoadReturned) |
    (now.read[now.load[r].tracker].busy & now.read[now.load[r].tracker].req = r)
  endforall;

invariant "write tracker owned by the burst it serves"
  forall t: WriteId do
    !now.write[t].busy |
    (now.store[now.write[t].req].phase = StoreFlying &
     now.store[now.write[t].req].tracker = t)
  endforall &
  forall w: StoreReq do
    now.store[w].phase != StoreFlying |
    (now.write[now.store[w].tracker].busy & now.write[now.store[w].tracker].req = w)
  endforall;

invariant "slots held by their own context"
  forall s: SlotId do
    !now.slot[s].busy |
    (SlotsNeeded(now.slot[s].ctx, now.slot[s].ins) > 0 &
     now.renamed[now.slot[s].ctx] > now.slot[s].ins)
  endforall;

invariant "no context takes another's minimum"
  forall c: Ctx do
    ReadHeld(now, c) <= READ_MIN + READ_CAP &
    WriteHeld(now, c) <= WRITE_MIN + WRITE_CAP &
    SlotsHeld(now, c) <= SLOT_MIN + SLOT_CAP &
    ReadAvailable(now, c) >= 0 &
    WriteAvailable(now, c) >= 0 &
    SlotsAvailable(now, c) >= 0
  endforall;

invariant "no load reads a line with an older write in flight"
  forall r: LoadReq do
    (now.load[r].phase != LoadReading & now.load[r].phase != LoadReturned) |
    forall w: StoreReq do
      StoreCtx(w) != LoadCtx(r) | StoreLine(now, w) != LoadLine(now, r) |
      now.store[w].phase = StoreAcked
    endforall
  endforall;

invariant "overlapping writes of a context never in flight together"
  forall w: StoreReq do
    forall v: StoreReq do
      w = v | StoreCtx(w) != StoreCtx(v) | StoreLine(now, w) != StoreLine(now, v) |
      now.store[w].phase != StoreFlying | now.store[v].phase != StoreFlying
    endforall
  endforall;

invariant "last write wins in memory"
  AllDone(now) ->
  forall c: Ctx do
    forall l: Line do now.memory[c][l] = Expected(now, c, l) endforall
  endforall;

-- Tick in the finished state so that the checker's stutter test reports
-- only real deadlocks. Every other change moves a request, a pointer or a
-- turn that is taken only when a request moves, so the graph has no cycle
-- apart from these two states and the cycles where nothing changes.
rule "finished"
  AllDone(now)
==>
  idle := !idle;
end;
