-- SIZES
const
  LINES: 2;
  WAYS: 2;
  BUFFERS: 2;
  MAX_STORES: 2;
  FETCH_DEPTH: 2;   -- groups between the I-cache and the fill unit
  LINE_GROUPS: 1;   -- groups in one trace line

type
  Line: scalarset(LINES);
  Way: scalarset(WAYS);
  BufferId: scalarset(BUFFERS);
  Version: 0 .. MAX_STORES;
  BeatCount: 0 .. 2;
  FetchCount: 0 .. FETCH_DEPTH;
  GroupCount: 0 .. LINE_GROUPS;

  BufferState: enum { FREE, ALLOCATED, READING, COMPLETE };

  FillBuffer: record
    state: BufferState;
    line: Line;
    victim: Way;
    beats: BeatCount;
    stale: boolean;
    fault: boolean;     -- SLVERR or DECERR on a beat
    version: Version;   -- data carried by the beats
  end;

  Transaction: record   -- L2 side of one AXI ID
    busy: boolean;
    line: Line;
    version: Version;
    sent: BeatCount;
  end;

  CacheWay: record
    valid: boolean;
    line: Line;
    version: Version;
  end;

  Group: record         -- 32 bytes of micro-ops on their way to the fill unit
    line: Line;
    version: Version;
    forwarded: boolean;
    way: Way;           -- source location, undefined when forwarded
    unfit: boolean;
  end;

  Source: record
    line: Line;
    version: Version;
    way: Way;
  end;

  TraceLine: record
    count: GroupCount;  -- zero when the line is empty
    group: array [0 .. LINE_GROUPS - 1] of Source;
  end;

-- STATE
var
  memory: array [Line] of Version;
  required: array [Line] of Version;  -- oldest version a new lookup may return
  stores: 0 .. MAX_STORES;

  inval_pending: boolean;
  inval_line: Line;
  inval_version: Version;
  fence_pending: boolean;

  bus: array [BufferId] of Transaction;
  buffer: array [BufferId] of FillBuffer;
  cache: array [Way] of CacheWay;

  fetch: array [0 .. FETCH_DEPTH - 1] of Group;
  fetch_count: FetchCount;

  open: TraceLine;
  queued: TraceLine;
  writing: TraceLine;
  trace: TraceLine;

-- HELPERS
procedure FreeBuffer(b: BufferId);
begin
  buffer[b].state := FREE;
  undefine buffer[b].line;
  undefine buffer[b].victim;
  undefine buffer[b].version;
  buffer[b].beats := 0;
  buffer[b].stale := false;
  buffer[b].fault := false;
end;

procedure EmptyLine(var t: TraceLine);
begin
  t.count := 0;
  undefine t.group;
end;

function Records(t: TraceLine; w: Way): boolean;
begin
  for i: 0 .. LINE_GROUPS - 1 do
    if i < t.count & t.group[i].way = w then
      return true;
    end;
  end;
  return false;
end;

function Fresh(t: TraceLine): boolean;
begin
  for i: 0 .. LINE_GROUPS - 1 do
    if i < t.count & t.group[i].version < required[t.group[i].line] then
      return false;
    end;
  end;
  return true;
end;

function Holds(t: TraceLine): boolean;
begin
  for i: 0 .. LINE_GROUPS - 1 do
    if i < t.count then
      if !(cache[t.group[i].way].valid
           & cache[t.group[i].way].line = t.group[i].line
           & cache[t.group[i].way].version = t.group[i].version) then
        return false;
      end;
    end;
  end;
  return true;
end;

function Live(b: BufferId): boolean;
begin
  return buffer[b].state != FREE & !buffer[b].stale;
end;

function Cached(l: Line): boolean;
begin
  return exists w: Way do cache[w].valid & cache[w].line = l end;
end;

function LiveFill(l: Line): boolean;
begin
  return exists b: BufferId do Live(b) & buffer[b].line = l end;
end;

function FreeBuffers(): 0 .. BUFFERS;
var n: 0 .. BUFFERS;
begin
  n := 0;
  for b: BufferId do
    if buffer[b].state = FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure Allocate(b: BufferId; l: Line; v: Way);
begin
  assert buffer[b].state = FREE "allocation of a busy buffer";
  buffer[b].state := ALLOCATED;
  buffer[b].line := l;
  buffer[b].victim := v;
end;

procedure CloseOpen();
begin
  if open.count > 0 then
    queued := open;
    EmptyLine(open);
  end;
end;

procedure PushGroup(g: Group);
begin
  assert fetch_count < FETCH_DEPTH "fetch overflow";
  fetch[fetch_count] := g;
  fetch_count := fetch_count + 1;
end;

-- KILL BROADCAST
procedure Kill(w: Way);
begin
  for i: 0 .. FETCH_DEPTH - 1 do
    if i < fetch_count & !fetch[i].forwarded then
      if fetch[i].way = w then
        fetch[i].unfit := true;
      end;
    end;
  end;
  if Records(open, w) then
    EmptyLine(open);
  end;
  if Records(queued, w) then
    EmptyLine(queued);
  end;
  if Records(writing, w) then
    EmptyLine(writing);
  end;
  if Records(trace, w) then
    EmptyLine(trace);
  end;
end;

-- STORES BY OTHER HARTS AND THIS ONE
ruleset l: Line do
  rule "store, then L2 invalidation"
    stores < MAX_STORES & !inval_pending
  ==>
  begin
    stores := stores + 1;
    memory[l] := memory[l] + 1;
    inval_pending := true;
    inval_line := l;
    inval_version := memory[l];
  end;

  rule "store, then fence.i"
    stores < MAX_STORES & !fence_pending
  ==>
  begin
    stores := stores + 1;
    memory[l] := memory[l] + 1;
    fence_pending := true;
  end;
end;

-- INVALIDATION
rule "invalidation accepted"
  inval_pending
==>
var l: Line;
begin
  l := inval_line;
  for b: BufferId do
    if Live(b) & buffer[b].line = l then
      buffer[b].stale := true;
    end;
  end;
  for w: Way do
    if cache[w].valid & cache[w].line = l then
      cache[w].valid := false;
      undefine cache[w].line;
      undefine cache[w].version;
      Kill(w);
    end;
  end;
  if required[l] < inval_version then
    required[l] := inval_version;
  end;
  inval_pending := false;
  undefine inval_line;
  undefine inval_version;
end;

-- FENCE.I
rule "fence.i accepted"
  fence_pending
==>
begin
  for w: Way do
    cache[w].valid := false;
    undefine cache[w].line;
    undefine cache[w].version;
  end;
  for b: BufferId do
    if buffer[b].state != FREE then
      buffer[b].stale := true;
    end;
  end;
  for i: 0 .. FETCH_DEPTH - 1 do
    if i < fetch_count then
      fetch[i].unfit := true;
    end;
  end;
  EmptyLine(open);
  EmptyLine(queued);
  EmptyLine(writing);
  EmptyLine(trace);
  for l: Line do
    required[l] := memory[l];
  end;
  fence_pending := false;
end;

-- DEMAND LOOKUP
ruleset l: Line; b: BufferId; v: Way do
  rule "lookup"
    fetch_count < FETCH_DEPTH
  ==>
  var g: Group;
      done: boolean;
  begin
    done := false;

    -- hit
    for w: Way do
      if !done & cache[w].valid & cache[w].line = l then
        assert cache[w].version >= required[l] "hit returns old bytes";
        g.line := l;
        g.version := cache[w].version;
        g.forwarded := false;
        g.way := w;
        g.unfit := false;
        PushGroup(g);
        done := true;
      end;
    end;

    -- forwarded critical half, or the error of a finished fill
    for f: BufferId do
      if !done & Live(f) & buffer[f].line = l then
        -- The fault is answered only after the last beat, because a freed
        -- buffer would let its ID be reused while the L2 still owes a beat.
        if buffer[f].fault then
          if buffer[f].state = COMPLETE then
            FreeBuffer(f);
          end;
        elsif buffer[f].beats > 0 then
          assert buffer[f].version >= required[l] "forward returns old bytes";
          g.line := l;
          g.version := buffer[f].version;
          g.forwarded := true;
          undefine g.way;
          g.unfit := false;
          PushGroup(g);
        end;
        done := true;
      end;
    end;

    -- miss
    -- A finished error fill is reused when no buffer is free, because a
    -- wrong-path error that nobody looks up again must not hold a buffer.
    if !done then
      if buffer[b].state = COMPLETE & buffer[b].fault & FreeBuffers() = 0 then
        FreeBuffer(b);
      end;
      if buffer[b].state = FREE then
        Allocate(b, l, v);
      end;
    end;
  end;
end;

-- PREFETCH
ruleset l: Line; b: BufferId; v: Way do
  rule "prefetch allocates"
    !Cached(l) & !LiveFill(l) & buffer[b].state = FREE & FreeBuffers() > 1
  ==>
  begin
    Allocate(b, l, v);
  end;
end;

-- AXI READ
ruleset b: BufferId do
  -- The L2 reads the line when the AR arrives, the oldest data the fill can
  -- carry.
  rule "AR sent"
    buffer[b].state = ALLOCATED
  ==>
  begin
    assert !bus[b].busy "AXI ID reused while busy";
    bus[b].busy := true;
    bus[b].line := buffer[b].line;
    bus[b].version := memory[buffer[b].line];
    bus[b].sent := 0;
    buffer[b].state := READING;
  end;
end;

ruleset b: BufferId; slverr: boolean do
  rule "R beat"
    bus[b].busy
  ==>
  begin
    switch buffer[b].state
    case READING:
      assert buffer[b].line = bus[b].line "beat for another line";
      if buffer[b].beats = 0 then
        buffer[b].version := bus[b].version;
      end;
      buffer[b].beats := buffer[b].beats + 1;
      if slverr then
        buffer[b].fault := true;
      end;
      if buffer[b].beats = 2 then
        buffer[b].state := COMPLETE;
      end;
    else
      error "R beat for a buffer that expects none";
    end;

    bus[b].sent := bus[b].sent + 1;
    if bus[b].sent = 2 then
      bus[b].busy := false;
      undefine bus[b].line;
      undefine bus[b].version;
      bus[b].sent := 0;
    end;
  end;
end;

-- INSTALL
ruleset b: BufferId do
  rule "install"
    buffer[b].state = COMPLETE & !buffer[b].stale & !buffer[b].fault
  ==>
  var w: Way;
  begin
    w := buffer[b].victim;
    assert !Cached(buffer[b].line) "line installed twice";
    if cache[w].valid then
      Kill(w);
    end;
    cache[w].valid := true;
    cache[w].line := buffer[b].line;
    cache[w].version := buffer[b].version;
    FreeBuffer(b);
  end;

  rule "stale fill retired"
    buffer[b].state = COMPLETE & buffer[b].stale
  ==>
  begin
    FreeBuffer(b);
  end;
end;

-- FILL UNIT
rule "fill unit takes a group"
  fetch_count > 0
==>
var g: Group;
begin
  g := fetch[0];
  for i: 0 .. FETCH_DEPTH - 1 do
    if i + 1 < fetch_count then
      fetch[i] := fetch[i + 1];
    else
      undefine fetch[i];
    end;
  end;
  fetch_count := fetch_count - 1;

  if g.unfit | g.forwarded then
    CloseOpen();
  else
    if open.count = LINE_GROUPS then
      CloseOpen();
    end;
    open.group[open.count].line := g.line;
    open.group[open.count].version := g.version;
    open.group[open.count].way := g.way;
    open.count := open.count + 1;
  end;
end;

rule "open line ends"
  open.count > 0
==>
begin
  CloseOpen();
end;

rule "queued line starts its write"
  queued.count > 0 & writing.count = 0
==>
begin
  writing := queued;
  EmptyLine(queued);
end;

rule "trace write completes"
  writing.count > 0
==>
begin
  trace := writing;
  EmptyLine(writing);
end;

-- REDIRECT
-- The open line is kept by a decode repair, and by a back-end repair that
-- names a later slot of the entry holding the line's last micro-op.
ruleset keep: boolean do
  rule "redirect"
    fetch_count > 0 | (open.count > 0 & !keep)
      | exists b: BufferId do buffer[b].state = COMPLETE & buffer[b].fault end
  ==>
  begin
    undefine fetch;
    fetch_count := 0;
    if !keep then
      EmptyLine(open);
    end;
    for b: BufferId do
      if buffer[b].state = COMPLETE & buffer[b].fault then
        FreeBuffer(b);
      end;
    end;
  end;
end;

-- RESET
startstate "reset"
begin
  for l: Line do
    memory[l] := 0;
    required[l] := 0;
  end;
  stores := 0;
  inval_pending := false;
  undefine inval_line;
  undefine inval_version;
  fence_pending := false;
  for b: BufferId do
    bus[b].busy := false;
    undefine bus[b].line;
    undefine bus[b].version;
    bus[b].sent := 0;
    FreeBuffer(b);
  end;
  for w: Way do
    cache[w].valid := false;
    undefine cache[w].line;
    undefine cache[w].version;
  end;
  undefine fetch;
  fetch_count := 0;
  EmptyLine(open);
  EmptyLine(queued);
  EmptyLine(writing);
  EmptyLine(trace);
end;

-- INVARIANTS
invariant "cached lines are current"
  forall w: Way do
    cache[w].valid -> cache[w].version >= required[cache[w].line]
  end;

-- A trace lookup is atomic here, so a valid line is a hit.
invariant "trace lines are current"
  Fresh(trace);

invariant "trace sources in flight are current"
  Fresh(open) & Fresh(queued) & Fresh(writing)
    & forall i: 0 .. FETCH_DEPTH - 1 do
        (i < fetch_count & !fetch[i].unfit & !fetch[i].forwarded)
          -> fetch[i].version >= required[fetch[i].line]
      end;

-- A source whose location no longer holds its bytes could never be killed.
invariant "trace sources name their bytes"
  Holds(open) & Holds(queued) & Holds(writing) & Holds(trace)
    & forall i: 0 .. FETCH_DEPTH - 1 do
        (i < fetch_count & !fetch[i].unfit & !fetch[i].forwarded)
          -> (cache[fetch[i].way].valid
              & cache[fetch[i].way].line = fetch[i].line
              & cache[fetch[i].way].version = fetch[i].version)
      end;

invariant "one copy of a line"
  forall v: Way do forall w: Way do
    (v != w & cache[v].valid & cache[w].valid) -> cache[v].line != cache[w].line
  end end;

invariant "one live fill per line"
  forall a: BufferId do forall b: BufferId do
    (a != b & Live(a) & Live(b)) -> buffer[a].line != buffer[b].line
  end end;

invariant "no live fill for a cached line"
  forall b: BufferId do
    Live(b) -> !Cached(buffer[b].line)
  end;

liveness "work drains"
  !inval_pending & !fence_pending & fetch_count = 0 & open.count = 0
    & queued.count = 0 & writing.count = 0
    & forall b: BufferId do buffer[b].state = FREE end;
