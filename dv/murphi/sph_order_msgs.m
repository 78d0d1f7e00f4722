-- Memory ordering messages

const
  CTX_COUNT: 2;
  INS_COUNT: 3;
  BYTE_COUNT: 2;
  ELEM_COUNT: 2;
  READ_IDS: 3;
  ERROR_BUDGET: 1;

type
  Ctx: 0..CTX_COUNT-1;
  Ins: 0..INS_COUNT-1;
  InsCount: 0..INS_COUNT;
  Byte: 0..BYTE_COUNT-1;
  Elem: 0..ELEM_COUNT-1;
  ReadId: 0..READ_IDS-1;
  Value: 0..INS_COUNT*ELEM_COUNT;
  LineByte: 0..CTX_COUNT*BYTE_COUNT-1;

  Template: enum {LoadEarlyLow, LoadEarlyHigh, LoadLate, StoreSplit, StorePair, Fence, Illegal};
  Kind: enum {LoadOp, StoreOp, FenceOp, IllegalOp};
  Phase: enum {Waiting, Reading, Returned, Complete, Committed, Finished};
  Burst: enum {Pending, Flying, Acked};

  Instr: record
    kind: Kind;
    early: boolean;
    reads: array[Byte] of boolean;
    target: array[Elem] of Byte;
    split: boolean;
  end;

  Status: record
    phase: Phase;
    dispatched: boolean;
    rid: ReadId;
    data: array[Byte] of Value;
    faulted: boolean;
    burst: array[Elem] of Burst;
    lost: boolean;
  end;

  Context: record
    program: array[Ins] of Instr;
    status: array[Ins] of Status;
    renamed: InsCount;
    head: InsCount;
    failed: boolean;
  end;

  Tracker: record
    busy: boolean;
    flying: boolean;
    ctx: Ctx;
    ins: Ins;
    dropped: boolean;
  end;

var
  context: array[Ctx] of Context;
  tracker: array[ReadId] of Tracker;
  memory: array[Ctx] of array[Byte] of Value;
  errors_left: 0..ERROR_BUDGET;

-- Build instructions

function MakeInstr(t: Template): Instr;
var
  result: Instr;
begin
  undefine result;
  for b: Byte do result.reads[b] := false; end;
  result.early := false;
  result.split := false;
  switch t
  case LoadEarlyLow:
    result.kind := LoadOp;
    result.early := true;
    result.reads[0] := true;
  case LoadEarlyHigh:
    result.kind := LoadOp;
    result.early := true;
    result.reads[1] := true;
  case LoadLate:
    result.kind := LoadOp;
    result.reads[0] := true;
    result.reads[1] := true;
  case StoreSplit:
    result.kind := StoreOp;
    result.target[0] := 0;
    result.target[1] := 0;
    result.split := true;
  case StorePair:
    result.kind := StoreOp;
    result.target[0] := 0;
    result.target[1] := 1;
  case Fence:
    result.kind := FenceOp;
  case Illegal:
    result.kind := IllegalOp;
  endswitch;
  if result.kind != LoadOp then
    undefine result.reads;
  endif;
  if result.kind != StoreOp then
    undefine result.target;
  endif;
  return result;
end;

-- Reset one instruction to its decoded state

procedure Decode(c: Ctx; i: Ins);
begin
  undefine context[c].status[i];
  context[c].status[i].dispatched := false;
  if context[c].program[i].kind = IllegalOp then
    context[c].status[i].phase := Complete;
  else
    context[c].status[i].phase := Waiting;
  endif;
end;

-- Burst and byte helpers

function Groups(c: Ctx; i: Ins): 1..ELEM_COUNT;
begin
  if context[c].program[i].split then return ELEM_COUNT; else return 1; endif;
end;

function InGroup(c: Ctx; i: Ins; g: Elem; e: Elem): boolean;
begin
  if context[c].program[i].split then return e = g; else return g = 0; endif;
end;

function Writes(c: Ctx; i: Ins; g: Elem; b: Byte): boolean;
begin
  return exists e: Elem do
    InGroup(c, i, g, e) & context[c].program[i].target[e] = b
  endexists;
end;

function StoreWrites(c: Ctx; i: Ins; b: Byte): boolean;
begin
  return context[c].program[i].kind = StoreOp &
         exists e: Elem do context[c].program[i].target[e] = b endexists;
end;

function ElemValue(i: Ins; e: Elem): Value;
begin
  return i * ELEM_COUNT + e + 1;
end;

-- Highest element of a store that writes a byte
function LastElem(c: Ctx; i: Ins; b: Byte): Elem;
var
  last: Elem;
begin
  undefine last;
  for e: Elem do
    if context[c].program[i].target[e] = b then last := e; endif;
  end;
  return last;
end;

function BurstsOverlap(c: Ctx; i: Ins; g: Elem; j: Ins; h: Elem): boolean;
begin
  return exists b: Byte do Writes(c, i, g, b) & Writes(c, j, h, b) endexists;
end;

function LoadOverlaps(c: Ctx; i: Ins; j: Ins): boolean;
begin
  return exists b: Byte do context[c].program[i].reads[b] & StoreWrites(c, j, b) endexists;
end;

-- Expected value of a byte as seen by instruction i

function Expected(c: Ctx; i: InsCount; b: Byte): Value;
var
  result: Value;
begin
  result := 0;
  for j: Ins do
    if j < i & StoreWrites(c, j, b) then
      result := ElemValue(j, LastElem(c, j, b));
    endif;
  end;
  return result;
end;

function ExpectedLost(c: Ctx; i: InsCount; b: Byte): boolean;
var
  lost: boolean;
begin
  lost := false;
  for j: Ins do
    if j < i & StoreWrites(c, j, b) then
      lost := context[c].status[j].lost;
    endif;
  end;
  return lost;
end;

-- Ordering rules

function HasData(p: Phase): boolean;
begin
  return p = Returned | p = Complete | p = Finished;
end;

function LoadMayRead(c: Ctx; i: Ins): boolean;
begin
  return forall j: Ins do
    j >= i |
    (context[c].program[j].kind = StoreOp ->
       (context[c].status[j].phase = Finished | !LoadOverlaps(c, i, j))) &
    (context[c].program[j].kind = FenceOp ->
       context[c].status[j].phase != Waiting)
  endforall;
end;

function FenceMayComplete(c: Ctx; i: Ins): boolean;
begin
  return forall j: Ins do
    j >= i |
    (context[c].program[j].kind = LoadOp -> HasData(context[c].status[j].phase)) &
    (context[c].program[j].kind = StoreOp -> context[c].status[j].phase = Finished)
  endforall;
end;

-- Drain in commit order and in group order, holding on overlapping bytes
function BurstMayIssue(c: Ctx; i: Ins; g: Elem): boolean;
begin
  return forall j: Ins do
    forall h: Elem do
      !(j < i | (j = i & h < g)) |
      context[c].program[j].kind != StoreOp |
      h >= Groups(c, j) |
      (context[c].status[j].phase = Finished) |
      (context[c].status[j].phase = Committed &
         context[c].status[j].burst[h] != Pending &
         (context[c].status[j].burst[h] = Acked | !BurstsOverlap(c, i, g, j, h)))
    endforall
  endforall;
end;

function FreeReadId(): ReadId;
begin
  for r: ReadId do
    if !tracker[r].busy then return r; endif;
  end;
  error "no free read id";
end;

function HasFreeReadId(): boolean;
begin
  return exists r: ReadId do !tracker[r].busy endexists;
end;

function AllDone(): boolean;
begin
  return (forall c: Ctx do
            context[c].head = INS_COUNT &
            forall i: Ins do
              context[c].program[i].kind != StoreOp |
              context[c].status[i].phase = Finished
            endforall
          endforall) &
         (forall r: ReadId do !tracker[r].busy endforall);
end;

-- Start from every program of context 0

ruleset t0: Template; t1: Template; t2: Template do
  startstate "program"
    context[0].program[0] := MakeInstr(t0);
    context[0].program[1] := MakeInstr(t1);
    context[0].program[2] := MakeInstr(t2);
    context[1].program[0] := MakeInstr(StorePair);
    context[1].program[1] := MakeInstr(Illegal);
    context[1].program[2] := MakeInstr(LoadEarlyLow);
    for c: Ctx do
      for i: Ins do Decode(c, i); end;
      context[c].renamed := 0;
      context[c].head := 0;
      context[c].failed := false;
      for b: Byte do memory[c][b] := 0; end;
    end;
    for r: ReadId do
      undefine tracker[r];
      tracker[r].busy := false;
    end;
    errors_left := ERROR_BUDGET;
  end;
end;

ruleset c: Ctx; i: Ins do

  -- Rename in program order
  rule "dispatch"
    context[c].renamed = i
  ==>
    context[c].status[i].dispatched := true;
    context[c].renamed := i + 1;
    if context[c].program[i].kind = StoreOp then
      context[c].status[i].phase := Complete;
    endif;
  end;

  -- Issue the read of an early or dispatched load
  rule "load request"
    context[c].program[i].kind = LoadOp &
    context[c].status[i].phase = Waiting &
    (context[c].program[i].early | context[c].status[i].dispatched) &
    LoadMayRead(c, i) &
    HasFreeReadId()
  ==>
  var
    r: ReadId;
  begin
    r := FreeReadId();
    tracker[r].busy := true;
    tracker[r].flying := true;
    tracker[r].ctx := c;
    tracker[r].ins := i;
    tracker[r].dropped := false;
    context[c].status[i].phase := Reading;
    context[c].status[i].rid := r;
  end;

  -- Deliver returned data once the load is dispatched
  rule "load deliver"
    context[c].program[i].kind = LoadOp &
    context[c].status[i].phase = Returned &
    context[c].status[i].dispatched
  ==>
  var
    r: ReadId;
  begin
    r := context[c].status[i].rid;
    if !context[c].status[i].faulted then
      for b: Byte do
        if context[c].program[i].reads[b] & !ExpectedLost(c, i, b) then
          assert context[c].status[i].data[b] = Expected(c, i, b)
            "load returns the latest older store of its context";
        endif;
      end;
    endif;
    undefine tracker[r];
    tracker[r].busy := false;
    context[c].status[i].phase := Complete;
    undefine context[c].status[i].rid;
    undefine context[c].status[i].data;
  end;

  rule "fence complete"
    context[c].program[i].kind = FenceOp &
    context[c].status[i].phase = Waiting &
    context[c].status[i].dispatched &
    FenceMayComplete(c, i)
  ==>
    context[c].status[i].phase := Complete;
  end;

  -- Commit in order, trapping on an illegal instruction or a read error
  rule "commit"
    context[c].head = i &
    context[c].status[i].phase = Complete
  ==>
  var
    other: Context;
    others: array[ReadId] of Tracker;
  begin
    context[c].head := i + 1;
    if context[c].program[i].kind = StoreOp then
      context[c].status[i].phase := Committed;
      for g: Elem do
        if g < Groups(c, i) then
          context[c].status[i].burst[g] := Pending;
        endif;
      end;
      context[c].status[i].lost := false;
    else
      context[c].status[i].phase := Finished;
    endif;

    if context[c].program[i].kind = IllegalOp |
       (context[c].program[i].kind = LoadOp & context[c].status[i].faulted) then
      other := context[1 - c];
      others := tracker;

      -- Free held lines of flushed loads, and mark reads still on AXI
      -- as dropped. An epoch compare at R time would alias once a read
      -- outlives as many flushes as the epoch has values.
      for r: ReadId do
        if tracker[r].busy & tracker[r].ctx = c & tracker[r].ins > i then
          if tracker[r].flying then
            tracker[r].dropped := true;
          else
            undefine tracker[r];
            tracker[r].busy := false;
          endif;
        endif;
      end;

      for k: Ins do
        if k > i then Decode(c, k); endif;
      end;
      context[c].renamed := i + 1;

      assert context[1 - c] = other "flush touches only its own context";
      for r: ReadId do
        assert others[r].busy & others[r].ctx != c -> tracker[r] = others[r]
          "flush touches only its own trackers";
      end;
    endif;
  end;

  ruleset g: Elem do

    rule "write burst"
      context[c].program[i].kind = StoreOp &
      context[c].status[i].phase = Committed &
      g < Groups(c, i) &
      context[c].status[i].burst[g] = Pending &
      BurstMayIssue(c, i, g)
    ==>
    var
      strobe: array[LineByte] of boolean;
    begin
      -- Place the group's bytes in the shared line and check their owner
      for o: LineByte do strobe[o] := false; end;
      for b: Byte do
        if Writes(c, i, g, b) then strobe[c * BYTE_COUNT + b] := true; endif;
      end;
      for o: LineByte do
        assert !strobe[o] | o / BYTE_COUNT = c "request carries one context";
      end;

      context[c].status[i].burst[g] := Flying;
    end;

    ruleset fail: boolean do
      rule "B response"
        context[c].program[i].kind = StoreOp &
        context[c].status[i].phase = Committed &
        g < Groups(c, i) &
        context[c].status[i].burst[g] = Flying &
        (!fail | errors_left > 0)
      ==>
        context[c].status[i].burst[g] := Acked;
        if fail then
          errors_left := errors_left - 1;
          context[c].status[i].lost := true;
          context[c].failed := true;
        else
          for b: Byte do
            if Writes(c, i, g, b) then
              memory[c][b] := ElemValue(i, LastElem(c, i, b));
            endif;
          end;
        endif;
        if forall h: Elem do
             h >= Groups(c, i) | context[c].status[i].burst[h] = Acked
           endforall then
          context[c].status[i].phase := Finished;
          undefine context[c].status[i].burst;
        endif;
      end;
    end;
  end;
end;

-- Return a read in any order, with or without an error

ruleset r: ReadId; fail: boolean do
  rule "R response"
    tracker[r].busy & tracker[r].flying &
    (!fail | errors_left > 0)
  ==>
  var
    c: Ctx;
    i: Ins;
  begin
    c := tracker[r].ctx;
    i := tracker[r].ins;
    if tracker[r].dropped then
      undefine tracker[r];
      tracker[r].busy := false;
    else
      if context[c].status[i].phase != Reading | context[c].status[i].rid != r then
        error "R response that the load does not expect";
      endif;
      tracker[r].flying := false;
      context[c].status[i].phase := Returned;
      context[c].status[i].faulted := fail;
      if fail then
        errors_left := errors_left - 1;
      else
        for b: Byte do
          if context[c].program[i].reads[b] then
            context[c].status[i].data[b] := memory[c][b];
          endif;
        end;
      endif;
    endif;
  end;
end;

-- Properties

invariant "fence waits for older loads and stores"
  forall c: Ctx do
    forall i: Ins do
      context[c].program[i].kind != FenceOp |
      context[c].status[i].phase = Waiting |
      FenceMayComplete(c, i)
    endforall
  endforall;

invariant "committed stores drain in order"
  forall c: Ctx do
    forall i: Ins do
      context[c].program[i].kind != StoreOp |
      context[c].status[i].phase = Waiting |
      context[c].status[i].phase = Complete |
      i < context[c].head
    endforall
  endforall;

invariant "last write wins in memory"
  AllDone() ->
  forall c: Ctx do
    forall b: Byte do
      ExpectedLost(c, INS_COUNT, b) | memory[c][b] = Expected(c, INS_COUNT, b)
    endforall
  endforall;

-- Hold the finished state so that any other state without an enabled rule
-- is reported as a deadlock. Every rule moves an instruction forward or
-- spends a bounded flush or error, so the graph has no livelock cycle.
rule "finished"
  AllDone()
==>
end;
