Design review
=============

The architecture plan was reviewed before any RTL was written, by reviewers who had no part in
it and worked only from the requirements and the plan. Each row below is a fault they showed
with a concrete failing case, the fix taken into the plan, and the test or run that covers it.
A second set of cases (rows R1 to R6) came from a later reading of the plan, with nothing run.
Rows 11 to 14 came from a review of the changed plan, in which trace lines embed direct calls
and the bandwidth targets are judged on the integer kernel suite. Its reviewer worked from the
requirements and the changed plan only. Rows 15 to 19 came from a review of the plan for two-ahead
prediction, by a reviewer who worked from the requirements and the whole plan.

The last column names the unit test, run or program that drives each case, with the model
check that would catch it. The cover point that shows each case was reached is listed in the
test plan, "Cover points". It does not say whether the run passes, which the known issues in
the README record. ``test-bpu``, ``test-tcache`` and ``test-trace`` are targets of their own,
and ``make test`` runs the first two and every run of the third.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - A window block ends with a not-taken branch that is the last micro-op of the open trace
       fill line. The next block hits the trace cache, and the branch later resolves taken. The
       fill unit appends the corrected path, so a line named "not taken" holds the taken path.
     - high
     - The fill unit closes the open line before any micro-op that does not follow its
       predecessor's recorded next PC, and drops the line when a redirect names a point at or
       before its last micro-op.
     - ``redirect_positions`` (``test-tcache``, redirects at every position of an open line
       and on a line completing in the repair cycle, each line compared with the model's),
       ``tc_partial`` (``test-trace``), ``nt_branch_end`` (``test-top``, later passes over the
       line compared with the stream)
   * - 2
     - A branch the BTB never saw resolves taken. The redirect names only the FTQ index and
       slot, so history repair cannot hash its PC, the RAS cannot push ``PC + 2`` or
       ``PC + 4`` for an unseen call, and training cannot allocate.
     - high
     - The redirect port carries the instruction's PC, length and transfer kind. Each FTQ entry
       keeps the history bits of its predicted taken exit.
     - ``test-top``, history and return-stack check after every named redirect, on branches
       that no predictor has seen yet, and ``random`` (``test-bpu``) with the same check after
       every repair
   * - 3
     - A call commits and frees its speculative RAS entry while the top still names it. After
       32 more pushes the entry is reused and linked to itself, and a later return predicts the
       wrong address.
     - high
     - The return stack keeps no links. Slot k of the speculative stack is the youngest live
       buffer entry that wrote slot k, found by a search of the buffer in every cycle, or the
       commit stack's slot k when there is none. An entry freed by commit is never found, and
       the commit stack holds the same address.
     - ``deep_calls`` and ``ras_wrap`` (``test-bpu``, restores with 33 or more live pushes and
       after the buffer wrapped), ``recursion``, ``callloop`` and ``ras_commit_wrap``
       (``test-top``, return-stack check)
   * - 4
     - A trace line embeds a direct call and ends inside the callee. No return address is
       pushed, so the callee's return mispredicts and repair restores a stack one entry short.
     - high
     - Superseded by rows 11 and 12. Trace lines embed direct calls. A block applies a push
       for each embedded call and then its exit's action, and repair applies them again up to
       the redirect slot.
     - ``embedded_calls`` (``test-bpu`` and ``test-tcache``), ``tc_callloop``, ``callloop`` and ``recursion``
       (``test-top``, return-stack check with the trace cache on)
   * - 5
     - F1 reads line Q from (set, way). An install then replaces Q in that slot and broadcasts
       the kill, but Q's micro-ops, still in F2, reach the fill unit later and build a trace
       line that no invalidation of Q can kill. A forwarded half from a fill later marked stale
       escapes the same way.
     - high
     - The kill is also compared with the source locations of bundles in F1 to F3, which marks
       them unfit for filling. Forwarded fill data is never a trace source.
     - ``test-icache`` (kill broadcasts), ``test-predecode`` (unfit marking),
       ``kill_fence_storm`` (``test-tcache``, kills of recorded locations, forwarded and unfit
       groups, the source check of ``lfe_tcache_chk``), ``tc_inval_smc`` and
       ``tc_inval_remote`` (``test-trace``)
   * - 6
     - A completed trace line waits in the write queue; the program stores new code and
       executes fence.i; the queued line is then written and hits with the old code. The same
       happens after sfence.vma with an old physical page.
     - high
     - fence.i, sfence.vma and setting the chicken bit also empty the write queue, cancel a
       write in progress and mark F1 to F3 unfit (F0 too, by row R1).
     - ``kill_fence_storm`` and ``prio_backpressure`` (``test-tcache``, fences with lines
       queued, every line handed over compared with the model's), ``tc_fencei_fill`` and
       ``tc_inval_smc`` (``test-trace``), ``fence_queued`` (``test-top``, no line taken before
       a fence becomes valid)
   * - 7
     - With the FTQ full of blocks of three taken transfers, the blocks in P0 and P1 overwrite
       history bits behind the oldest snapshot, and repair of the oldest entry folds wrong bits.
     - high
     - The history ring holds at least the longest history plus 52 x 6 bits (1,024 bits are
       built).
     - ``test-npc`` (ring writes, three pairs in one repair across the ring end, FTQ-full
       stalls), ``ftq_full_taken3`` (``test-top``, history check after a repair of the oldest
       entry with trace blocks of three taken transfers in the full FTQ)
   * - 8
     - Fill buffer 0 has a read in flight and the block alone is reset. After reset buffer 0
       reuses ID 0 and takes the old line's beats as the new line. The walker port has the same
       hole.
     - medium
     - The L2 read port, the walker and the back end share the block's reset, and the reset
       tests reset the models with the block.
     - ``reset_traffic`` (``test-top``, ``test-sim2``), ``test-icache`` reset in mid-traffic
   * - 9
     - Trace-hit redirect: P1 picks the way at edge 3, F0 reads the new FTQ entry in cycle 4,
       and the micro-op transfers at edge 6, over the 5-cycle limit.
     - high
     - P1 drives the trace data-array address directly when the fetch path holds no older
       block. The I-cache-hit count is redone as transfer at edge 8 (no early ITLB start is
       built), which meets its limit of 8.
     - ``make measure`` (I-cache hit at most 8 cycles, trace hit at most 5, judged from the
       quiet redirects that each path delivered first), ``tc_tag_first`` (``test-trace``)
   * - 10
     - Deep recursion with commit delayed fills a 32-entry speculative RAS, and after a
       mispredict the first call stalls on commit while the FTQ has room, so the redirect bound
       depends on commit.
     - medium
     - With one RAS action per block the speculative buffer has 64 entries, more than the
       blocks in flight. The bound's preconditions are stated.
     - ``deep_calls`` and ``ras_wrap`` (``test-bpu``, recursion up to 96 deep with commit
       delayed up to 150 cycles, where the return-stack checker asserts that the buffer never
       fills), ``recursion`` and ``deep_bound`` (``test-top``, redirect bound)
   * - R1
     - Window block X is in F0 and gets the old page from the ITLB while an sfence.vma is
       accepted. Only F1 to F3 are marked unfit, so X builds a trace line with the old
       translation, and the After redirect squashes only the micro-ops.
     - high
     - sfence.vma also marks the bundle in F0 (and a lookup made for a redirect target) unfit.
     - ``tc_sfence_f0`` (``test-trace``, fresh-translation check, cover of a fill within 4
       cycles of an accepted sfence.vma)
   * - R2
     - A trace line is rewritten with the same name but fewer micro-ops while an older FTQ
       entry still names it with a count of eight. The entry passes the name check and reads
       micro-ops that are not there.
     - high
     - When a trace way is rewritten or killed, every unfetched FTQ entry that names it is
       marked and takes the mismatch redirect whatever name it finds.
     - ``test-ftq`` (marks of unfetched and newly written trace entries), ``test-tcache``
       (``rd_ok`` of every read), ``tc_way_rewrite`` (``test-trace``, whose cover shows only
       aliasing starts close together)
   * - R3
     - A sequential block ends with a 32-bit instruction that straddles its window. The next
       block is predicted at the window end, in the middle of that instruction, and nothing
       checks the fall-through address.
     - high
     - Blocks record their end in halfwords (17 for a straddle). Predecode compares every
       block's real end with the predicted next PC and raises a decode redirect, and a straddle
       without its continuation restarts at the instruction.
     - ``rvc`` program (``test-top``), ``test-predecode``
   * - R4
     - A 32-bit instruction straddles a page whose second page faults. The micro-op looks the
       same as a fault on the first page, so the trap value is wrong and the fault repeats.
     - high
     - Each micro-op lane has ``exc_upper``, set when the fault belongs to ``pc + 2``.
     - ``straddle_fault`` and ``sv39`` (``test-top``), ``test-predecode``
   * - R5
     - A Sv48 512 GB leaf is cached as two 1 GB entries. An sfence.vma by address removes only
       the one that matches, and the other keeps the old mapping.
     - medium
     - The ITLB stores a 512 GB leaf as one entry of its own level, matched and flushed on
       ``VA[47:39]`` only, and applies the same rule to a walk in flight.
     - ``sfence_giant`` (``test-top``, ``test-sim2``)
   * - R6
     - A trace-tag read-modify-write or a full training queue stalls the first prediction read
       after a redirect, and the trace-hit redirect takes 6 or 7 cycles.
     - medium
     - The first prediction read after a redirect has priority over trace-tag writes and
       training. A tag write goes beside a lookup on its own way's RAM, the trace writer is
       held off the tag port until that block has read its line, and training updates wait or
       are dropped.
     - ``prio_backpressure`` (``test-tcache``), ``backpressure`` (``test-bpu``, a monitor
       asserts ``lk_ready`` is never low with ``lk_prio``), ``tc_tag_first`` (``test-trace``),
       ``make measure`` (trace hit at most 5 cycles)
   * - 11
     - Line L = ``i0; jal ra,f; f0..f5`` ends at eight micro-ops with exit kind "none", and the
       next line is ``f6; f7; ret``. P0 updates the return stack from the micro-BTB's exit kind
       and never pushes L's return address, and P1 sees no difference. The return pops the
       caller's address, and repair from the return's checkpoint leaves the stack one entry
       short on every iteration.
     - high
     - Each micro-BTB entry carries the block's summary (``PCNT``, ``PTOP``), which P0
       applies. P1 applies the full actions from the descriptor's return addresses and
       overrides when its summary differs. Repair restores the checkpoint
       and applies the block's actions again up to the redirect slot, with the push addresses
       from the block's own buffer entry.
     - ``embedded_calls`` (``test-bpu``, repair at every slot of blocks with one to three
       embedded calls and at a return to own push), the proof ``ras_buffer`` (the buffer never
       fills),
       ``tc_callloop`` (``test-top``, hot loops with calls whose return falls in the same line
       or the next, return-stack check after every redirect)
   * - 12
     - Line ``i0; jal ra,g; g0; g1; ret`` returns to its own push. Its micro-BTB exit kind is a
       return, so P0 takes the caller's address from the stack top. P1 corrects it and writes
       the same entry back, so the block overrides on every execution.
     - medium
     - A return exit of an entry with ``PCNT`` above 0 is a return to own push, and P0 takes
       the stored next PC instead of the stack top.
     - ``tc_callloop`` (``test-top``, override count on loops with leaf calls inside lines),
       ``embedded_calls`` (``test-bpu``)
   * - 13
     - The suite measures above 4.5 except on two kernels. Nothing says whether the targets
       hold per kernel, on a mean or on totals. Inputs, compiler version and flags are not
       fixed, and they move the figure more than most front-end choices.
     - high
     - Ten kernels, one of each kind. Inputs, seeds, compiler version and flags were committed
       before any measurement. Both targets hold for every kernel, with the suite's totals
       reported beside them, and a kernel is never changed or dropped to raise a figure.
     - the suite's commit precedes its first measurement (*Test plan*, "Integer kernel
       suite"), ``make measure`` prints every kernel against both targets
   * - 14
     - Sorting random keys mispredicts a near coin-flip compare at every step. At 20
       mispredictions per 1,000 micro-ops, 1000 / 7 + 15 x 20 is about 443 cycles, 2.3
       micro-ops per cycle and about 1.25 times the chicken-bit mode, whatever the front end
       does. A short run also carries a cold start of thousands of cycles that the budget left
       out.
     - high
     - The budget gains a cold-start term, runs are at least 500,000 instructions, and each
       kernel's arithmetic from its Spike log is listed as a known risk. A kernel is never
       resolved by changing its input or dropping it.
     - ``make suite-bound`` (each kernel's bound from its commit log), the ``risk-*`` lines of
       the README's known issues, the cycle accounting of ``make measure``
   * - 15
     - The commit port retires one FTQ entry per cycle. With trace blocks of four micro-ops and
       commit 20 cycles after delivery, the 48 entries fill after about 24 cycles, and next-PC
       select is then held to one block per cycle, at most four micro-ops per cycle with no
       misprediction at all.
     - high
     - The commit port retires up to two entries per cycle in order (``s_commit_second``), and
       the FTQ hands both to training.
     - ``test-ftq`` (two commits per cycle with redirects on either committing entry), the
       proof ``ftq_order`` (two writes, two fetch takes and two commits per cycle), every
       ``test-top`` run with the two-commit back end (cover ``two_commits``)
   * - 16
     - Blocks X (an embedded call pushing r) and Y commit in one cycle while the training queue
       is full, and X's update is dropped. X's buffer entry is freed, a later top that names it
       resolves to the commit stack, which lacks r, and a redirect restores a stack that differs
       from the correct path.
     - high
     - The return stack's commit stack takes both committed entries' actions in the commit
       cycle and never queues or drops one. Only the SRAM hint tables drop updates.
     - ``test-ras`` (two commits per cycle), the proof ``ras_repair`` (two commits per cycle),
       ``train_full`` (``test-bpu``, full training queues with two commits per cycle and the
       return-stack check)
   * - 17
     - A loop line X with three branches pairs with itself, so P0 issues (X, X) every cycle.
       B's lookup and the next C's lookup meet on the same trace-tag set, bimodal row and data
       line on every pass, so banks conflict in every cycle, and two data banks give only 1.5
       lines per cycle on unrelated lines.
     - medium
     - The trace tag array, TAGE, the ITT and the trace data array have a second read copy.
       Every lookup and read uses its own copy, and fills and training write both.
     - ``pair_self`` (``test-tcache``, both lookups and both reads on one line in every cycle),
       ``pair_loops`` (``test-bpu``), the conflict causes of ``make measure``
   * - 18
     - A pair learned after hash()'s return to insert() replays insert()'s successor when
       hash() returns to lookup(), so P1B overrides at a cost of two cycles on every change of
       call site.
     - medium
     - A pair never starts with a block that has a return-stack action, and its second block
       never exits by a return, so no pair holds a successor that depends on the stack. This is
       narrower than the plan, which kept B's start in the entry and issued A alone when the
       top differed; the narrower rule keeps P0's return-stack work and history update at one
       block's width.
     - ``leaf_sites`` (``test-bpu``, a leaf returning alternately to two call sites, with the
       override count), ``test-ras``
   * - 19
     - P1B writes B's full return-stack actions in the cycle in which P1 writes the next
       pair's first block, up to six pushes. A block issued two after B (B = ``call f; ...;
       call g``, then g's tail) reads f's return address from B's buffer entry before P1B has
       written it, so its next PC is stale and P1 overrides.
     - medium
     - P1 and P1B each write one block's full actions in the same cycle. Pushes that P0 did
       not know are placeholders tagged with their buffer entry, and every read in the cycle of
       a check sees the checked addresses through a bypass.
     - ``nested_calls`` (``test-bpu``, with the override count and the return-stack check),
       ``test-ras`` (P1 and P1B writes in one cycle), the proof ``ras_repair`` (fails with the
       bypass removed)
