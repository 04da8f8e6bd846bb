Model checking of the fill and kill protocol
============================================

The I-cache fill, L2 invalidation, fence.i and trace-kill protocol is checked by two Murphi
models at the smallest sizes at which requests collide. ``make model`` builds them with rumur
and runs them outside CI with four threads (``model/model.mk``, about ten minutes, logs in
``$(BUILD)/model``). A run that reports an error, or gives no result within 300 s, fails.

Memory data is a version number per line, and a store increments it. Every store is followed
either by an L2 invalidation of its line (another hart patched code) or by a fence.i of this
hart. The L2 reads a line when the AR arrives, which is the oldest data a fill can carry.

Both models check the following properties.

- No I-cache hit, forwarded half or trace hit returns a version older than the last
  invalidation of its line or the last fence.i, for every lookup that starts after the cycle
  in which that invalidation or fence.i was accepted.
- Every trace source in flight (F1 to F3, the fill unit's group register, the open line, the
  write queue, the write in progress) and every valid trace line names an I-cache location
  that still holds exactly its bytes. A source that does not could never be killed by a later
  invalidation.
- A line is cached at most once, at most one fill that is not stale exists per line, and no
  such fill exists for a cached line.
- Progress. The message model proves with a rumur liveness property that all work can drain
  from every reachable state. The cycle model asserts that an install is held for at most one
  cycle, and fence.i or an invalidation for at most one cycle per fill buffer plus one, and it
  uses rumur's deadlock check.

Message model
-------------

``model/lfe_fill_msg.m`` takes one message as one atomic step: demand lookups, prefetch
allocation, AR, R beats (OKAY or SLVERR, interleaved freely between IDs and in order within
one), install, stale retirement, invalidation, fence.i, fetch groups on their way to the fill
unit, the fill unit's open line, one queued line, the write in progress, the trace array and
redirects. A redirect empties the groups in flight. It keeps the open line when it is a decode
repair, or a back-end repair that names a later slot of the entry holding the line's last
micro-op, and drops it otherwise. A finished error fill is reused for a new miss when no buffer
is free. The L2 side
of each AXI ID is tracked separately, and an R beat for a buffer that expects none and an AR
on an ID with a beat still owed are errors. Here the invalidation's stale mark, probe, clear
and kill form one step, and their two-cycle timing is left to the cycle model.

Cycle model
-----------

``model/lfe_fill_pipe.m`` takes one clock cycle per step. The step's parameters are the
inputs of the cycle (a new fetch request, one R beat, the victim way of an allocation, a
choice for the followed group, and a busy tag port), and stores happen between edges. It
holds F0, F1 (arrays or a forwarded half), F2, F3, the fill unit's group register, its open
line and write queue, the trace cache's tag write and data write, and the trace array, with
only these stalls:

- F0 and fence.i are held in an install cycle.
- A miss in F1 cancels the request in F0 and re-issues the missed one.
- An install is held while the invalidation probe is in its second cycle.
- An invalidation is held while an install is ready.
- A line can stay open, and wait in the write queue, for any number of cycles.
- The tag write waits while the tag port is busy, which is a cycle with ``lk_prio`` or a
  cycle of the write hold. A lookup without ``lk_prio`` goes ahead beside the tag write and
  does not delay it.
- The data write waits for a cycle without a fetch read. Any kill in its cycle holds the valid
  bit, and the write is then repeated unless the kill named the line's source.

It also checks that groups leave F1 in request order, with none skipped or repeated across
miss re-issue.

The end of the write hold depends on P1 and on fetch reads, which are not modelled, so the
busy port is a free input in every cycle of the tag write step. Any run of busy cycles can
occur, which covers every hold and also runs that the RTL cannot make (a single busy
cycle). A version run by hand kept the hold as a flop while the line is queued or waits for
its tag write, set in the cycle after ``lk_prio`` and ended at a cycle of the model's choice.
It found no error in 7,520,183 states and 1,122 s at a load average of 14 to 21, and it is
not run by ``make model``.

The I-cache's install holds after a restart (the third and fourth cycles after a repair, and
the wait for the read of the trace line selected for the first block) are not in the cycle
model, which installs a completed fill in the next cycle that no probe takes. The RTL's
longest waits are given in *Larawag-IFU interface specification*, section L2 invalidate port.
Neither model has been run with these holds.

The tag write clears the valid bit of the way it writes, also in a cycle that cancels the
line. The way is chosen from flops, and the model lets it be the way of the valid trace line
or another way. In the second case the old line leaves the model when the new one is
written.

The trace side follows the order of ``lfe_tfill`` and ``lfe_tcache``. For a group in F3 in
cycle c that ends its line in the scan, it is as follows, one cycle per step at best.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Step
     - Cycle
     - Kill of a source of the line, or fence.i
   * - F3
     - c
     - the group is marked unfit, and the fill unit compares the kill itself
   * - Group register, scan
     - c + 1
     - the group is not taken, and the open line closes without it
   * - Open line
     - from c + 1
     - the line is dropped
   * - Write queue
     - from c + 2
     - the line is not offered in that cycle and leaves the queue without a write
   * - Tag write
     - from c + 3
     - the write is cancelled (``wr_abort``), and a tag write in that cycle still happens
       and leaves its way invalid
   * - Data write
     - from c + 4
     - no valid bit is set, and the write is cancelled
   * - Trace array
     - from c + 5
     - the line is cleared

The valid bits are read by the P0 compare of a lookup and again by a fetch read in the cycle
after the read (R + 1). Both reads see a state in which the trace invariant holds, so the model
checks the valid bits rather than the reads. A lookup beside a tag write leaves the written
way out of its P0 compare, and that way's valid bit stays clear from the end of the write
cycle until the data write sets it, so neither read can find the new tag before its data.

Sizes and results
-----------------

Runs use four threads (``MODEL_THREADS``). ``split`` is the cycle model at a second size,
generated by ``model.mk``, which is the smallest at which an install and an invalidation probe
can kill two locations in one cycle. The times below were taken by ``make model`` (limit
``MODEL_TIMEOUT``, 1200 s per run) on a machine shared with other jobs, at a load average of 15 to 25 on
eight cores, so an idle machine runs them faster. The hand run of the message model was timed
earlier, at a load average of about 15.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - ``lfe_fill_msg``
     - 1 set x 2 ways, 2 lines, 2 buffers, 2 stores, 2 groups in flight, trace lines of one
       group
     - 4,392,541
     - 429 s
   * - ``lfe_fill_msg`` (run by hand)
     - as above with trace lines of two groups and 1 store
     - 1,467,688
     - 139 s
   * - ``lfe_fill_pipe``
     - 1 set x 2 ways, 2 lines, 2 buffers, 2 stores
     - 5,994,327
     - 728 s
   * - ``lfe_fill_pipe`` ``split``
     - 2 sets x 1 way, 3 lines, 2 buffers, 1 store
     - 1,676,471
     - 165 s

Every run reports no error. The cycle model has fewer states than with the earlier writer
and its tag read step (6,757,255), and it took 1,084 s of processor time in a run by hand at a
load average of about 25. At the load of these runs the message model and the cycle model
both took more than 300 s, so the limit is 1200 s. The cycle model at 1 set x 2 ways with 3
lines and 1 store did not finish within the earlier limit of 300 s (a version
without the trace writer's steps passed 10 million states in 270 s) and is not run.

What the models leave out
-------------------------

- The cycle model follows one group from F1 to the trace array and leaves the others out,
  because the kill acts on each group alone. It has no SLVERR or DECERR fill, no prefetch and
  no redirect, which the message model covers.
- The cycle model leaves out every drop of a group or line on the trace side: a back-end
  flush of the group in the scan, a repair that drops the open line, a push into a full queue,
  a kill of another source of the line, a line whose name the set already holds, sfence.vma
  and the chicken bit. The I-cache part never reads the trace side, so a drop leads to no
  state that is not also reached without it. With the earlier writer, which read the tag
  array in a step of its own, a run with these drops reached the same number of states as
  one without them.
- The fill unit's repair timing is therefore not modelled. After ``be_flush`` it closes no line
  for two cycles and drops or keeps the open line a cycle after the repair, and in that time
  the kill is compared with the line as in any other cycle.
- The trace lookup's candidates held from P0 to P1, ``chg_vec``, the FTQ's marks and the name
  check of a fetch read are not modelled. They keep a trace block consistent with its FTQ
  entry and change no valid bit.
- Address translation is not modelled, so the reason that sfence.vma clears the trace side
  and F0 (an old translation) is not checked.
- Trace lines hold one source group, except in the hand run of the message model, and the
  cycle model's write queue holds the followed line alone. The queue's other lines and the
  writer's other work appear as waiting.
- F2 and F3 never stall, and the fetch buffer between F1 and F2 and the predecode carry are
  not modelled. They are further F1 to F3 stages for the kill compare.
- A run has at most two stores (one in the ``split`` run), and the RTL's four buffers and four
  ways are not run.
- A trace lookup is atomic in the message model. The cycle model checks the trace array
  against the requirement of the previous cycle, because the fetch path reads the valid bit
  again two cycles after P0.

Rules decided
-------------

- The error of a fill is answered only after its last beat, and then exactly once.
- The kill and fence.i compare every trace line, the fill unit's group register, the open
  line, the queued lines and the write in progress (tag write and data write). A data write
  in a kill cycle sets no valid bit.
- The kill and fence.i also act on a group moving from F1 to F2, from F2 to F3 and from F3
  into the fill unit in the same cycle. An unfit or forwarded group closes the open trace
  line and never enters one.
- F1 reads the valid flops in the cycle in which the tag and data arrive, never a copy
  registered in F0.
- The probe compares tag copy B, read in the acceptance cycle t, with the valid flops in
  t + 1.
- An install is not started in the cycle after an invalidation is accepted, so the kill bus
  carries one location per cycle.
- An invalidation is not accepted while an install is ready, so installs go first. An
  invalidation then waits at most one cycle per fill buffer plus one (three cycles with the
  model's two buffers).
- A line installing in the cycle an invalidation of the same line is accepted cannot occur,
  because acceptance is not allowed in an install cycle, and the buffer is marked stale in t,
  so it does not install in t + 1.
- fence.i is not accepted in an install cycle. It then waits, like an invalidation, at most
  one cycle per fill buffer plus one. fence.i also cancels a trace data write in its cycle.
- A buffer allocated in the cycle that accepts fence.i, or an invalidation of its line, starts
  stale. Earlier runs that left such a buffer unmarked also found no error, but that relies on
  the L2 sending an invalidation only after its store is visible to every later read.
- A stale fill that ends in SLVERR or DECERR is freed without an answer. fence.i marks every
  busy buffer stale, including a finished error fill waiting for its lookup. A redirect flush
  also frees such a fill, and a new miss reuses it when no buffer is free.
- A lookup of a line whose live fill has no beat yet, or has an error but not yet its last
  beat, is a miss without allocation, and the requester retries. A demand miss to a line held
  only by stale fills allocates a new buffer, and a prefetch allocates only while at least two
  buffers are free.
- A full write queue drops its oldest line.

Counterexamples and tests
-------------------------

The models found each case below with the rule named in its first column, and none occurs
with the rules decided above. Lines are A, B and C, and t is the cycle of the event named
first.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Case
     - Trace
     - Directed test
   * - Error answered at the first faulting beat (message model)
     - Lookup of A misses and allocates buffer 0, AR ID 0, beat 1 with SLVERR, the next lookup
       of A gets the error and frees buffer 0, beat 2 of ID 0 arrives at a free buffer (a new
       miss would reuse ID 0).
     - I-cache: miss on A, the L2 returns beat 1 with SLVERR and holds beat 2 for 20 cycles
       while fetch retries A. Expected: no ``resp_err`` and no AR on that ID before beat 2,
       one ``resp_err`` after it, and a new AR on the following retry.
   * - Kill not compared with the write in progress (both models)
     - Message: A is installed, a lookup hits it, its line closes and leaves the queue for the
       earlier writer's tag read-modify-write, the invalidation of A kills its way, and the
       write completes with A's old bytes. Cycle: A's line is in that read-modify-write when a
       fill of C with A's way as its victim installs, and the line is written with a source
       that now holds C.
     - Top level: a loop in line A builds a trace line while fetch reads keep the data array
       busy, and an invalidation of A (in a second run, a fill that evicts A) is timed at
       each cycle of the write. Expected: no trace hit at the loop start after the kill until
       A is fetched again.
   * - Install allowed in the cycle after an invalidation is accepted (cycle model,
       ``split`` size)
     - B is cached in set 1, A in set 0, and a fill of C (set 0, victim A) is in flight. The
       invalidation of B is accepted in t, the cycle of C's last beat. In t + 1 the install
       kills A's location and the probe kills B's.
     - I-cache: A and B cached in different sets, every way of A's set valid, a miss on C with
       victim A, and C's last beat in the cycle the invalidation of B is accepted. Expected:
       kills for both locations in different cycles, and misses on A and B afterwards.
   * - Invalidation accepted whenever no install happens in that cycle (cycle model,
       2 stores)
     - A fill of A completes in the cycle an invalidation of B is accepted. In t + 1 the probe
       holds the install and a second invalidation is accepted, because no install happens
       in that cycle. One invalidation per cycle holds the install for ever.
     - I-cache: with a fill complete, ``s_inval_valid`` is held high for 20 cycles with
       changing lines. Expected: the install within two cycles of the last beat, and each
       invalidation accepted within five cycles.
   * - fence.i accepted in an install cycle, with the install's valid bit set after the clear
       (cycle model)
     - A fill of A reads the old version, the store and fence.i follow, the fence.i is
       accepted in the install cycle, and the install's valid bit survives the clear.
     - I-cache: ``s_fencei_valid`` raised in the install cycle of a fill of A. Expected:
       ``s_fencei_ready`` low in that cycle, and the first lookup of A after acceptance misses
       and issues a new AR.
   * - Kill not applied to the group leaving F3 (cycle model)
     - A group from A is in F3 when a fill of C with A's way as its victim installs. The group
       enters the open line with a source that now holds C.
     - Top level: a loop in line A builds a trace line, and a fill that evicts A's way is
       timed at each cycle from F1 to the fill unit, followed by an invalidation of A.
       Expected: no trace hit at the loop start after the invalidation.
   * - Kill not applied to the F1 result of its own cycle (cycle model)
     - F1 reads A in the cycle a fill of C with A's way as its victim installs. The group
       enters F2 fit, with a source that now holds C.
     - I-cache: lookup of A in t - 1, install of C into A's way in t. Expected: the response
       in t has ``resp_hit`` with ``src_valid`` low or ``unfit`` set.
   * - Valid bits registered in F0 (cycle model)
     - A is cached, its invalidation is accepted in t, and a lookup of A enters F0 in t + 1.
       The probe clears the valid bit at the end of t + 1, and F1 in t + 2 hits the old bytes.
       A lookup in F0 in a fence.i cycle likewise becomes a fit trace source.
     - I-cache: A cached, invalidation of A accepted in t, lookups of A presented in t, t + 1
       and t + 2. Expected: the lookups in t + 1 and t + 2 miss and issue an AR, and the one
       in t may hit.

No counterexample was found with the order of the built trace cache and fill unit, with the
tag write beside lookups and the write hold. To show that the model reaches the scan and the
writer's steps, copies of it were run with the kill compare removed from the scan, from the
tag write, and from the data write together with the hold of the valid bit, and with the
tag write's kill compare skipped in busy cycles (a hold that would also delay the cancel).
Each copy failed "trace sources name their bytes" within 228,216 states.

The bound checker of the trace cache asserts that every source of a valid line and of the
line in progress is valid in the I-cache. That check cannot see a source whose way was refilled
with another line, which the second property above covers, and it does not cover the open
line and the queued lines.
