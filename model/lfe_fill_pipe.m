-- SIZES
const
  SETS: 1;
  WAYS: 2;
  LINES: 2;         -- line l lives in set l % SETS
  BUFFERS: 2;
  MAX_STORES: 2;
  PORT_WAIT: BUFFERS + 1;   -- cycles fence.i or an invalidation waits for installs

type
  Line: 0 .. LINES - 1;
  Way: 0 .. WAYS - 1;
  Slot: 0 .. SETS * WAYS - 1;   -- kill location (set, way)
  BufferId: 0 .. BUFFERS - 1;
  Version: 0 .. MAX_STORES;
  Sequence: 0 .. 1;

  BufferState: enum { FREE, READING, COMPLETE };

  FillBuffer: record
    state: BufferState;
    line: Line;
    victim: Slot;
    beats: 0 .. 2;
    stale: boolean;
    version: Version;   -- what the L2 read when the AR went out
  end;

  CacheEntry: record
    valid: boolean;
    line: Line;
    version: Version;
  end;

  Request: record
    valid: boolean;
    sequence: Sequence;
    line: Line;
  end;

  -- Where the followed group is: decode stages, the fill unit's group
  -- register, its open line and write queue, then the writer's tag write and
  -- data write.
  Stage: enum { IDLE, F2, F3, SCAN, OPEN, QUEUED, TAG_WRITE, DATA_WRITE };

  Source: record        -- 32 bytes read from the arrays, with their location
    line: Line;
    version: Version;
    slot: Slot;
  end;

  TraceLine: record
    valid: boolean;
    source: Source;
  end;

-- STATE
var
  memory: array [Line] of Version;
  required: array [Line] of Version;   -- oldest version a lookup may return
  required_before: array [Line] of Version;  -- the same, one cycle ago
  stores: 0 .. MAX_STORES;

  inval_pending: boolean;
  inval_line: Line;
  inval_version: Version;
  inval_wait: 0 .. PORT_WAIT;
  fence_pending: boolean;
  fence_wait: 0 .. PORT_WAIT;

  probe_valid: boolean;     -- invalidation accepted last cycle, tag copy B read
  probe_line: Line;
  install_held: boolean;

  buffer: array [BufferId] of FillBuffer;
  cache: array [Slot] of CacheEntry;

  f0: Request;
  f1: Request;
  next_sequence: Sequence;
  expected_sequence: Sequence;

  stage: Stage;           -- the followed group
  followed: Source;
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
end;

function SlotOf(l: Line; w: Way): Slot;
begin
  return (l % SETS) * WAYS + w;
end;

procedure ClearSlot(s: Slot);
begin
  cache[s].valid := false;
  undefine cache[s].line;
  undefine cache[s].version;
end;

procedure ClearRequest(var r: Request);
begin
  r.valid := false;
  undefine r.sequence;
  undefine r.line;
end;

procedure Forget();
begin
  stage := IDLE;
  undefine followed;
end;

function Live(b: BufferId): boolean;
begin
  return buffer[b].state != FREE & !buffer[b].stale;
end;

function Cached(l: Line): boolean;
begin
  return exists w: Way do
    cache[SlotOf(l, w)].valid & cache[SlotOf(l, w)].line = l
  end;
end;

function LiveFill(l: Line): boolean;
begin
  return exists b: BufferId do Live(b) & buffer[b].line = l end;
end;

function InstallReady(): boolean;
begin
  return exists b: BufferId do
    buffer[b].state = COMPLETE & !buffer[b].stale
  end;
end;

function Allocates(): boolean;
begin
  return f1.valid & !Cached(f1.line) & !LiveFill(f1.line)
    & exists b: BufferId do buffer[b].state = FREE end;
end;

function Killed(kill: boolean; kill_slot: Slot; slot: Slot): boolean;
begin
  return kill & kill_slot = slot;
end;

function Holds(t: Source): boolean;
begin
  return cache[t.slot].valid & cache[t.slot].line = t.line
    & cache[t.slot].version = t.version;
end;

-- STORES BY OTHER HARTS AND THIS ONE
-- The L2 side runs between clock edges. A store lands in memory before the
-- L2 sends its invalidation, and before this hart issues its fence.i.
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

-- ONE CLOCK CYCLE
-- The parameters are the inputs of one cycle: a new fetch request, one R
-- beat, the victim way of an allocation, the followed-group choice, and
-- whether lk_prio or the write hold keeps the writer off the tag port.
ruleset fetch_go: boolean; fetch_line: Line;
        beat_go: boolean; beat_buffer: BufferId;
        victim: Way; choice: boolean; tag_busy: boolean do
  rule "cycle"
    (fetch_go | fetch_line = 0)
    & (beat_go -> buffer[beat_buffer].state = READING)
    & (!beat_go -> beat_buffer = 0)
    & (victim = 0 | Allocates())
    & (choice -> ((stage = IDLE & f1.valid) | stage = SCAN | stage = OPEN
                  | stage = QUEUED | stage = DATA_WRITE
                  | (stage = TAG_WRITE & trace.valid & !tag_busy)))
    & (tag_busy -> stage = TAG_WRITE)
  ==>
  var ready: boolean;
      installing: boolean;
      install: BufferId;
      accept_inval: boolean;
      accept_fence: boolean;
      kill: boolean;
      kill_slot: Slot;
      kills: 0 .. 2;
      clear_slot: array [Slot] of boolean;
      s: Slot;
      hit: boolean;
      result: Source;
      delivered: boolean;
      miss: boolean;
      found: boolean;
      allocating: boolean;
      allocate: BufferId;
      lookup_line: Line;
      f0_accepted: boolean;
      tag_write: boolean;
  begin
    -- INSTALL AND PORT SELECT
    -- An install waits while the invalidation probe owns its second cycle, so
    -- the kill bus carries one location per cycle. An invalidation waits while
    -- any install is ready, so a stream of invalidations cannot starve fills.
    -- fence.i is not accepted in an install cycle, because its clear would
    -- race the install's valid bit.
    ready := InstallReady();
    installing := false;
    undefine install;
    for b: BufferId do
      if !installing & !probe_valid & buffer[b].state = COMPLETE
         & !buffer[b].stale then
        installing := true;
        install := b;
      end;
    end;
    assert !(install_held & ready & !installing) "install held two cycles";

    accept_inval := inval_pending & !ready;
    accept_fence := fence_pending & !installing;

    -- KILL BROADCAST
    kill := false;
    undefine kill_slot;
    kills := 0;
    for t: Slot do
      clear_slot[t] := false;
    end;
    if installing then
      if cache[buffer[install].victim].valid then
        kill := true;
        kill_slot := buffer[install].victim;
        kills := 1;
      end;
    end;
    if probe_valid then
      for w: Way do
        s := SlotOf(probe_line, w);
        if cache[s].valid & cache[s].line = probe_line then
          clear_slot[s] := true;
          if !Killed(kill, kill_slot, s) then
            kill := true;
            kill_slot := s;
            kills := kills + 1;
          end;
        end;
      end;
    end;
    assert kills <= 1 "two kill locations in one cycle";

    -- F1 LOOKUP
    hit := false;
    undefine result;
    delivered := false;
    miss := false;
    allocating := false;
    undefine allocate;
    undefine lookup_line;
    if f1.valid then
      lookup_line := f1.line;
      found := false;
      for w: Way do
        s := SlotOf(f1.line, w);
        if !found & cache[s].valid & cache[s].line = f1.line then
          assert cache[s].version >= required_before[f1.line]
            "I-cache hit returns old bytes";
          found := true;
          hit := true;
          delivered := true;
          result.line := f1.line;
          result.version := cache[s].version;
          result.slot := s;
        end;
      end;
      for b: BufferId do
        if !found & Live(b) & buffer[b].line = f1.line then
          found := true;
          if buffer[b].beats > 0 then
            assert buffer[b].version >= required_before[f1.line]
              "forwarded half returns old bytes";
            delivered := true;
          else
            miss := true;
          end;
        end;
      end;
      if !found then
        miss := true;
        for b: BufferId do
          if !allocating & buffer[b].state = FREE then
            allocating := true;
            allocate := b;
          end;
        end;
      end;
      if delivered then
        assert f1.sequence = expected_sequence "fetch order";
        expected_sequence := 1 - expected_sequence;
      end;
    end;

    -- FOLLOWED GROUP
    -- One group is followed from F1 to the trace array, and the others are
    -- left out because the kill acts on each group alone. The kill and
    -- fence.i act on the group in every stage, also in the cycle in which it
    -- moves on. Without choice the group waits where the design lets it (open
    -- line, queue, a fetch read on the data array). Drops by repairs, a full
    -- queue, a name already in the set, sfence.vma and the chicken bit are
    -- left out, because the I-cache never reads the trace side, so a drop
    -- reaches no state that is not reached without it.
    if (trace.valid & Killed(kill, kill_slot, trace.source.slot))
       | accept_fence then
      trace.valid := false;
      undefine trace.source;
    end;

    -- A lookup without lk_prio goes ahead beside the tag write, so only
    -- lk_prio and the write hold delay it. The hold is taken as any run of
    -- busy cycles, because its end depends on P1 and fetch reads. The write
    -- still happens in a cycle that cancels the line, and it clears the valid
    -- bit of its way, which holds the trace line when choice is set.
    tag_write := stage = TAG_WRITE & !tag_busy;
    if tag_write & choice then
      trace.valid := false;
      undefine trace.source;
    end;
    if stage != IDLE then
      if Killed(kill, kill_slot, followed.slot) | accept_fence then
        Forget();
      end;
    end;
    switch stage
    case F2:
      stage := F3;
    case F3:
      stage := SCAN;
    case SCAN:
      if choice then
        stage := QUEUED;
      else
        stage := OPEN;
      end;
    case OPEN:
      if choice then
        stage := QUEUED;
      end;
    case QUEUED:
      if choice then
        stage := TAG_WRITE;
      end;
    case TAG_WRITE:
      if tag_write then
        stage := DATA_WRITE;
      end;
    -- Any kill in the cycle of the data write holds the valid bit, and the
    -- write is repeated unless the kill named the line's source.
    case DATA_WRITE:
      if choice & !kill then
        trace.valid := true;
        trace.source := followed;
        Forget();
      end;
    else
      if hit & choice & !accept_fence
         & !Killed(kill, kill_slot, result.slot) then
        stage := F2;
        followed := result;
      end;
    end;

    -- F0, F1
    f0_accepted := f0.valid & !installing & !miss;
    if miss then
      f0.valid := true;
      f0.sequence := f1.sequence;
      f0.line := f1.line;
      next_sequence := 1 - f1.sequence;
      ClearRequest(f1);
    elsif f0_accepted then
      f1 := f0;
      ClearRequest(f0);
    else
      ClearRequest(f1);
    end;
    if !f0.valid & fetch_go then
      f0.valid := true;
      f0.sequence := next_sequence;
      f0.line := fetch_line;
      next_sequence := 1 - next_sequence;
    end;

    -- FILL BUFFERS
    for b: BufferId do
      if buffer[b].state = COMPLETE & buffer[b].stale then
        FreeBuffer(b);
      end;
    end;
    if beat_go then
      buffer[beat_buffer].beats := buffer[beat_buffer].beats + 1;
      if buffer[beat_buffer].beats = 2 then
        buffer[beat_buffer].state := COMPLETE;
      end;
    end;
    if accept_inval then
      for b: BufferId do
        if Live(b) & buffer[b].line = inval_line then
          buffer[b].stale := true;
        end;
      end;
    end;
    if accept_fence then
      for b: BufferId do
        if buffer[b].state != FREE then
          buffer[b].stale := true;
        end;
      end;
    end;

    -- ARRAYS
    if installing then
      cache[buffer[install].victim].valid := true;
      cache[buffer[install].victim].line := buffer[install].line;
      cache[buffer[install].victim].version := buffer[install].version;
      FreeBuffer(install);
    end;
    for t: Slot do
      if clear_slot[t] | accept_fence then
        ClearSlot(t);
      end;
    end;

    -- ALLOCATION AND AR
    -- The L2 answers with what it holds when the AR arrives, the oldest data
    -- the fill can carry. A buffer allocated in the cycle that accepts fence.i
    -- or an invalidation of its line starts stale.
    if allocating then
      buffer[allocate].state := READING;
      buffer[allocate].line := lookup_line;
      buffer[allocate].victim := SlotOf(lookup_line, victim);
      buffer[allocate].version := memory[lookup_line];
      buffer[allocate].stale := accept_fence
        | (accept_inval & inval_line = lookup_line);
    end;

    -- PORTS
    install_held := ready & !installing;
    for l: Line do
      required_before[l] := required[l];
    end;
    probe_valid := accept_inval;
    if accept_inval then
      probe_line := inval_line;
      if required[inval_line] < inval_version then
        required[inval_line] := inval_version;
      end;
      inval_pending := false;
      undefine inval_line;
      undefine inval_version;
      inval_wait := 0;
    else
      undefine probe_line;
      if inval_pending then
        assert inval_wait < PORT_WAIT "invalidation held too long";
        inval_wait := inval_wait + 1;
      end;
    end;
    if accept_fence then
      for l: Line do
        required[l] := memory[l];
      end;
      fence_pending := false;
      fence_wait := 0;
    elsif fence_pending then
      assert fence_wait < PORT_WAIT "fence.i held too long";
      fence_wait := fence_wait + 1;
    end;
  end;
end;

-- RESET
startstate "reset"
begin
  for l: Line do
    memory[l] := 0;
    required[l] := 0;
    required_before[l] := 0;
  end;
  stores := 0;
  inval_pending := false;
  undefine inval_line;
  undefine inval_version;
  inval_wait := 0;
  fence_pending := false;
  fence_wait := 0;
  probe_valid := false;
  undefine probe_line;
  install_held := false;
  for b: BufferId do
    FreeBuffer(b);
  end;
  for t: Slot do
    ClearSlot(t);
  end;
  ClearRequest(f0);
  ClearRequest(f1);
  next_sequence := 0;
  expected_sequence := 0;
  Forget();
  trace.valid := false;
  undefine trace.source;
end;

-- INVARIANTS
-- A lookup that starts in cycle t reads the valid bits in t + 1, and an
-- invalidation accepted in t clears them at the end of t + 1.
invariant "cached lines are current"
  forall t: Slot do
    cache[t].valid -> cache[t].version >= required_before[cache[t].line]
  end;

invariant "trace lines are current"
  trace.valid -> trace.source.version >= required_before[trace.source.line];

invariant "trace sources name their bytes"
  (stage != IDLE -> Holds(followed))
  & (trace.valid -> Holds(trace.source));

invariant "one copy of a line"
  forall a: Slot do forall b: Slot do
    (a != b & cache[a].valid & cache[b].valid) -> cache[a].line != cache[b].line
  end end;

invariant "one live fill per line"
  forall a: BufferId do forall b: BufferId do
    (a != b & Live(a) & Live(b)) -> buffer[a].line != buffer[b].line
  end end;

invariant "no live fill for a cached line"
  forall b: BufferId do
    Live(b) -> !Cached(buffer[b].line)
  end;
