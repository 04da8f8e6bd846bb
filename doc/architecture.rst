Larawag-IFU microarchitecture
=============================

Larawag-IFU is a decoupled front end. A two-stage prediction pipeline (P0, P1) writes fetch
blocks into a 48-entry fetch target queue (FTQ). A fetch pipeline (F0 to F3) drains the FTQ in
order through the ITLB, the I-cache, predecode and eight decoders into a micro-op queue that
feeds rename eight lanes wide. One clock and one synchronous active-low reset cover the whole
block. The port-level behaviour is specified in *Larawag-IFU interface specification*
(``doc/interface.rst``). This note describes how the RTL meets it.

P0 predicts from a 64-entry micro-BTB, so a taken exit costs no bubble. P1 forms the final
block from the trace cache, the main BTB, TAGE, the indirect target table (ITT) and the return
stack, and overrides P0 at the cost of one bubble when the two disagree. The trace cache holds
512 lines of up to eight decoded micro-ops along predicted paths. A trace block is delivered
with one read of its data array, without the ITLB, the I-cache or predecode, and a fill unit
builds the lines from the decoded I-cache stream. The I-cache also prefetches the lines of
window blocks that wait in the FTQ. Pairs of trace blocks are predicted and delivered two per cycle
(`Two-ahead prediction`_).

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Job
   * - ``lfe_top``
     - ``rtl/lfe_top.v``
     - ports and wiring
   * - ``lfe_npc``
     - ``rtl/lfe_npc.v``, ``rtl/lfe_npc_p0.v``, ``rtl/lfe_npc_p1.v``, ``rtl/lfe_npc_learn.v``,
       ``rtl/lfe_npc_ring.v``, ``rtl/lfe_npc_acts.v``, ``rtl/lfe_npc_ftq.v``,
       ``rtl/lfe_npc_trn.v``, ``rtl/lfe_ras_acts.v``
     - P0 and P1: next-PC select, taken-path history ring, P1 block formation and override,
       repair, training fan-out of a committed entry, return-stack actions of an FTQ entry
   * - ``lfe_ubtb``
     - ``rtl/lfe_ubtb.v``
     - 64-entry fully associative micro-BTB, looked up in P0
   * - ``lfe_hist``
     - ``rtl/lfe_hist.v``, ``rtl/lfe_fold.vh``
     - folded histories of the six tagged TAGE tables
   * - ``lfe_btb``
     - ``rtl/lfe_btb.v``, ``rtl/lfe_btb_update.v``
     - main BTB, 1,024 sets of four ways over 32-byte windows, four transfers per way and
       up to two ways per window, training pipeline
   * - ``lfe_itt``
     - ``rtl/lfe_itt.v``
     - 512-entry four-way indirect target table for ``jalr`` exits that are not returns, which
       also learns the returns that the return stack mispredicts
   * - ``lfe_bank_arb``
     - ``rtl/lfe_bank_arb.v``
     - two-bank arbitration between lookups and training, one instance in ``lfe_btb`` and one
       in ``lfe_itt``
   * - ``lfe_tage``
     - ``rtl/lfe_tage.v``, ``rtl/lfe_tage_hash.v``, ``rtl/lfe_tage_train.v``
     - TAGE with a bimodal base and six tagged tables, three predictions per block, write
       queue
   * - ``lfe_ras``
     - ``rtl/lfe_ras.v``, ``rtl/lfe_ras_find.v``, ``rtl/lfe_ras_apply.v``
     - return stack: 32-entry commit stack, 64-entry speculative buffer, block checkpoints,
       slot search and the actions of one block applied to the top
   * - ``lfe_ftq``
     - ``rtl/lfe_ftq.v``
     - 48 entries, redirect register, truncation and repair, trace marks, ordered commit,
       training read-out
   * - ``lfe_fseq``
     - ``rtl/lfe_fseq.v``
     - F0 and F1 control: takes FTQ entries in order, ITLB and I-cache requests, miss retry,
       fetch buffer, trace block delivery and bypass, trace clear
   * - ``lfe_itlb``
     - ``rtl/lfe_itlb.v``
     - 48-entry fully associative ITLB, permission checks, walker port, sfence.vma, context,
       second lookup port for prefetch
   * - ``lfe_icache``
     - ``rtl/lfe_icache.v``, ``rtl/lfe_icache_fill.v``, ``rtl/lfe_pfetch.v``
     - 64 KB 4-way I-cache, four fill buffers, AXI read master, invalidation, fence.i, kills,
       FTQ-directed prefetch (``lfe_pfetch``)
   * - ``lfe_predecode``
     - ``rtl/lfe_predecode.v``, ``rtl/lfe_rvc_expand.v``
     - F2: instruction boundaries, RVC expansion, straddle carry, transfer check, decode redirect
   * - ``lfe_decode``
     - ``rtl/lfe_decode.v``, ``rtl/lfe_decode_lane.v``
     - F3: eight RV64GC decoders, illegal-instruction tagging (a second instance decodes
       trace groups)
   * - ``lfe_uopq``
     - ``rtl/lfe_uopq.v``
     - micro-op queue (32 entries) with decoded and trace inputs, and the rename interface
   * - ``lfe_tcache``
     - ``rtl/lfe_tcache.v``, ``rtl/lfe_tcache_lookup.v``, ``rtl/lfe_tcache_select.v``,
       ``rtl/lfe_tcache_write.v``, ``rtl/lfe_tcache_read.v``, ``rtl/lfe_tcache_probe.v``,
       ``rtl/lfe_tcache_desc.vh``
     - trace cache, 64 sets of eight ways: lookup in P0, selection in P1, fetch read, line
       writer, kills and clears
   * - ``lfe_tfill``
     - ``rtl/lfe_tfill.v``, ``rtl/lfe_tfill_lane.v``, ``rtl/lfe_tfill_queue.v``
     - trace fill unit: cuts the decoded I-cache stream into lines, four-line write queue
   * - ``lfe_regs``
     - ``rtl/lfe_regs.v``
     - register port, control register, hart ID, performance counters
   * - RAM wrappers
     - ``rtl/lfe_ram_1rw.v``
     - single-port arrays, tiled onto ASAP7 fakeram macros above 4,096 bits, flops below
   * - shared definitions
     - ``rtl/lfe_defs.vh``, ``rtl/lfe_hist_hash.vh``
     - widths, field layouts and encodings, and the history pair of a taken transfer

``lfe_npc`` instantiates ``lfe_ubtb``, ``lfe_hist``, ``lfe_btb``, ``lfe_itt``, ``lfe_tage`` and
``lfe_ras``, and ``lfe_icache`` instantiates the prefetcher. Every other unit is instantiated by
``lfe_top``. ``lfe_ras_acts`` works out the pushes and exit action of an FTQ entry, once for a
repair and once for each committed entry in ``lfe_npc_acts``, and once for the trace selection
in ``lfe_npc_p1``. The files are read in the order of ``rtl/lfe.f``.

Macro simulation models live in ``rtl/sim/`` and are listed only in the simulation file lists.
Bound checkers live in ``rtl/chk/`` (one per unit, ``lfe_<unit>_chk.sv``, bound from
``rtl/chk/lfe_binds.sv``).

Pipeline
--------

========  ============================================================================
Stage     Work
========  ============================================================================
P0        ``pc_reg`` holds block start A. The micro-BTB (keyed by A) gives the next start,
          the exit kind, the history pairs and the return-stack action that P0 assumes for
          A. The next-PC mux picks, from highest priority: FTQ repair (back-end, decode or
          trace name-mismatch redirect), P1 override, micro-BTB, sequential. The BTB, ITT,
          TAGE and trace tag arrays are read for A in this cycle and their tags compared.
P1        Forms the final block for A from the trace selection, or from the BTB window
          with TAGE, the ITT and the return stack, or from the micro-BTB. Writes the FTQ
          entry at the end of the cycle, and overrides P0 when the final block leaves
          differently.
F0        ``lfe_fseq`` takes the oldest unfetched FTQ entry. For a window block it looks up
          the ITLB (flops, combinational) and presents the window's PA to the I-cache
          macros. A trace block reads the trace data array instead (`Trace delivery`_).
F1        I-cache tag and data macros are read for all four ways, compared and selected.
          The 32 bytes enter the fetch buffer (up to four bundles).
F2        ``lfe_predecode`` aligns up to eight instructions of the head bundle, expands RVC,
          checks the block's prediction, and registers the group.
F3        ``lfe_decode`` decodes the registered group combinationally, and the micro-op
          queue writes it at the end of the cycle (straight into its output register when
          empty).
========  ============================================================================

The cycle in which the next-PC mux forms A is cycle N. In N, ``lfe_npc`` presents A and its
folded histories (the state after the block before A) to every predictor array, and the arrays
latch them at the edge that loads ``pc_reg``. The units compare tags in P0 and register their
results for P1 at the edge where A moves from P0 to P1 (``adv``). A block moves to P1 whether or
not the units can take the next lookup in that cycle, so a training write never delays it. A
lookup that a unit refuses is issued again from ``pc_reg`` in the next cycle, and the block
behind waits in P0 until its arrays have been read. The first lookup after a repair always goes
(``lk_prio``).

When the final block differs from P0's prediction in its next start, its history pairs, its exit
kind or its push address, P1 overrides: the block in P0 is squashed, the history and the return
stack are restored to A's start and A's final pairs and action applied, the micro-BTB learns the
final block, and the final next start is looked up. A itself is written to the FTQ in the same
cycle when the FTQ has room, so an override costs exactly one bubble.

A back-end redirect is registered in the FTQ at edge 0. In cycle 1 the FTQ truncates the named
entry and drives the repair, and P0's PC is loaded at edge 1. P0 runs in cycle 2, P1 in cycle 3
and the FTQ entry is written at edge 3. F0 reads it in cycle 4, F1 in cycle 5, F2 in cycle 6, F3
in cycle 7, and the first micro-op sits in the queue's output register from edge 7 and
transfers at edge 8. This is exactly the specification's limit of 8 cycles for an I-cache hit,
so no stage may be added on this path, and neither an override of the first block after a
repair nor an I-cache install delays it. Starting the ITLB lookup in cycle 1 would give one cycle of margin, and it is not
built. The trace-hit path is in `Trace delivery`_.

The raw redirect valid flushes F0 to F3, the fetch buffer, predecode state and the micro-op
queue at edge 0 itself. Every micro-op in the front end is younger than every micro-op already
delivered, and a back-end redirect names a delivered micro-op, so a back-end redirect flushes the
whole fetch pipeline and queue.

Two-ahead prediction
--------------------

Next-PC select can predict, and the trace path deliver, two trace blocks per cycle. With one
block per cycle the rename bandwidth between mispredictions is the length of a block, and trace
lines end after three branches, after any ``jalr`` and at eight micro-ops, so most trace blocks
hold four to six micro-ops. A pair (A, B) of trace blocks is issued by P0 in one cycle, A is
checked in P1 as before and B one cycle later in P1B, each is written into the FTQ as its own
entry, and the fetch sequencer can take two consecutive trace blocks in one cycle into a
micro-op queue that takes sixteen micro-ops per cycle. The I-cache path keeps its one 32-byte
window per cycle. The FTQ commits up to two entries per cycle, and training takes both.
``PAIR_DISABLE`` (``CTRL`` bit 1) or ``TC_DISABLE`` turns pairs and the double take off, and
the front end then runs one block per cycle as in release 1.0. Reset clears ``PAIR_DISABLE``,
so pairs are on after reset.

The sections below give the design of each unit's part. The narrowing of the pair rule against
the plan is the fix of *Design review*, row 18.

Two-ahead next-PC select
~~~~~~~~~~~~~~~~~~~~~~~~

Next-PC select issues two trace blocks in one cycle when the micro-BTB holds them as a pair.
A pair (A, B) is kept in A's micro-BTB entry. The entry describes A as before and, when its pair
bit is set, also B's exit: end, kind, direction, next PC C, fall-through, history pairs and their
count, and B's return-stack summary (embedded pushes and the address they leave on top). B's
start is A's next PC, so it is not stored again. The micro-BTB keeps its 64 entries.

Pair rule
^^^^^^^^^

We form a pair only under these conditions:

* A and B are both trace blocks.
* A has no return-stack action at all. It has no embedded call push, and its exit is not a
  call, an indirect call, a return or a co-routine return.
* B does not exit by a return or a co-routine return.
* A and B together take at most three history pairs.

The plan allows A to exit by a return and any pair whose return-stack summaries fit one
block's summary. We narrowed the rule so that P0 stays as fast as with one block. Without a
return-stack action in A, B's checkpoint equals A's, and the pair's summary is B's own, so the
return stack applies it as one block's summary. Without a return at B's exit, C is a stored
address and B's history pairs are stored values, so P0 never hashes the return-stack top for B.
With at most three pairs for both blocks, the history takes one update of today's width in P0.
Loop bodies that end in a taken back edge pair with themselves under this rule.

P0
^^

P0 looks up A as before. When the hit holds a pair, pairs are enabled, A's trace lookup is not
suppressed and the rule above holds for the entry, P0 wants to issue the pair. It issues it when
every unit takes the lookups in that cycle:

* the main lookup (copy A of every array) for C, with the folds after both blocks' pairs;
* the second lookup (copy B of TAGE, the ITT and the trace tags) for B, with the folds after A's
  pairs. The BTB is not read for B, because a trace block takes its transfers from the
  descriptor.

A moves into P1 and B into its read stage. The history takes A's pairs and then B's in one
update, and the return stack applies the pair's summary. When a unit refuses the lookups, A
advances alone and B waits in P0 as a first block, exactly as a refused lookup waits today.

The folds after A and the folds after both blocks are formed in parallel from the same base, and
the pair is picked late, because it depends on the units' lookup ready.

Second block
^^^^^^^^^^^^

B spends one cycle in its read stage while copy B of the arrays is read, and enters P1B when A
is written into the FTQ. P1B checks B in the same cycle as P1 checks C. It forms B as P1 forms a
trace block, from copy B's TAGE prediction, ITT target and trace selection, and compares it with
the pair's B part. P1B drives B's full return-stack actions into the return stack's second write
port.

.. list-table:: Timing of a pair issued in cycle t
   :header-rows: 1

   * - Cycle
     - P0
     - P1
     - B read
     - P1B
     - FTQ writes at the end of the cycle
   * - t
     - A and B
     -
     -
     -
     -
   * - t+1
     - C
     - A
     - B
     -
     - A on the first port
   * - t+2
     - next
     - C
     - next B
     - B
     - B on the first port, C on the second

B's FTQ entry has its own snapshot. Its history pointer and folds are the state after A, and its
return-stack checkpoint is A's.

P1B results
^^^^^^^^^^^

* B's trace lookup hits and matches the pair: B is written, and C follows it on the second port.
* B's trace lookup misses: the pair is cut after A. The entry's pair bit is cleared, the history
  and the return stack go back to B's start, everything younger is squashed, and P0 starts again
  at B, which is predicted as a first block.
* B differs in next PC, pairs, exit kind, push address or return-stack actions: P1B overrides
  B. B is written corrected, everything younger than B (C in P1, the next B and P0) is squashed,
  and P0 starts again at B's corrected next PC with the folds after B. This costs at most two
  cycles. The corrected B is written into A's entry when it still fits the rule, and the pair is
  cut otherwise.

A P1B override or cut wins over a P1 override in the same cycle, because B is older than C. A P1
override of A squashes B and C. P1 also overrides a pair's A that is not a trace block or has a
return-stack action, even when its next PC holds, so that its entry is written back without B.
A repair squashes every stage as today. A block that waits in P1B after its override (the FTQ is full)
holds P0, so no block enters P1 before it is written, and the trace cache can drop the block's
stale lines at the next advance.

The return stack checks B exactly two cycles after the pair's advance. When the FTQ is full and
A is not written in B's read cycle, B cannot enter P1B in time. B is then cut in that cycle
behind A, which stays in P1, and P0 starts again at B. This costs cycles only while the FTQ is
full, when next-PC select is ahead of fetch anyway.

Learning
^^^^^^^^

The micro-BTB learns a pair from P1. When P1 writes a trace block X, and the block written just
before it from P1 was a trace block W issued alone with a micro-BTB entry and no return-stack
action, W's entry becomes the pair (W, X) if X fits the rule. The write checks that the entry
still holds W, because it may have been replaced in between. Writing a block of its own into an
entry clears its pair, and so does a repair that moves a trace exit's target, which is B's start.

FTQ writes
^^^^^^^^^^

A block alone is written on the first port at the end of its P1 cycle, as before. With B in P1B,
B goes on the first port and the P1 block behind it on the second port, so the older block is
always on the first port. When the FTQ has room for one entry only, B is written alone and the
P1 block waits. A block in P1 is never written while an older B waits in P1B.

History and in-flight blocks
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Up to 53 blocks can be in flight: 48 FTQ entries, two in P0, one in P1, one in B's read stage and
one in P1B. Each takes at most six history bits, so with the longest table history of 256 bits
the live part of the ring is at most 574 bits, and the 1,024-bit ring does not change. A pair
writes at most six bits into the ring in one cycle, the same as one block.

Control and events
^^^^^^^^^^^^^^^^^^

``pair_disable`` (``PAIR_DISABLE`` or ``TC_DISABLE``) only stops P0 from issuing pairs. Pairs
already issued finish normally, so the bit may change in any cycle. With pairs off, next-PC
select issues one block per cycle exactly as in release 1.0.

.. list-table::
   :header-rows: 1

   * - Event
     - Condition
   * - ``pair_event``
     - B of a pair is written into the FTQ
   * - ``p1b_override_event``
     - P1B overrides B or cuts the pair after a trace miss (not the cut of a B that could not
       enter P1B while the FTQ was full)
   * - ``lk_conflict_event``
     - P0 wanted to issue a lookup and a unit held it with its lookup ready low

Checks of the pair pipeline
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The next-PC unit testbench runs with pairs off, because its cycle model predicts one block per
cycle. With pairs off the unit behaves as in release 1.0, and a bound assertion in that bench
checks that no pair is issued. Pairs are checked by the bound checker in every testbench that
instantiates next-PC select:

* the younger of two writes in one cycle starts at the older one's next PC and history pointer;
* a second write never comes without the first, and the first of two writes is a trace block;
* B waits in its read stage only with A in P1, and P1 never writes ahead of an older B;
* a pair is issued only together with the main lookup.

The predictor testbench adds the pair cases (pairs on and off, cuts, loops that pair with
themselves, pair-bit toggles). The next-PC redirect proof takes the pair ports as free inputs,
so it covers a repair with pairs on and off.

Return stack with two-ahead prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pair rule keeps the return stack's work per cycle close to what it was. The first block A
of a pair has no return-stack action, so B starts from A's checkpoint and P0 applies the pair's
summary, which is B's own, as one block's summary. Both FTQ entries record that one checkpoint.
We check A in P1 one cycle after the advance and B in P1B two cycles after it, in the same cycle
in which P1 checks the block C issued after the pair. P1 and P1B each write one block's full
actions, so up to six pushes go into the buffer in one cycle, in two entries.

Placeholders
^^^^^^^^^^^^

With one block per cycle, P1 wrote the pushes that P0 did not know in the cycle right after the
advance, and a single register fix covered the slot below the top. B's pushes arrive a cycle
later, after C has already been applied on top of them, so a pop in C can move one of B's
unknown pushes to the top. We therefore tag every stack value instead of fixing one slot.

* An advance writes each embedded push that its summary does not carry as a placeholder: the
  value is zero and a tag names the buffer entry and the push within it. The push left on top
  by a summary whose exit does not push is known, and so is the exit's own push.
* The top, the slot below it, the registered search, the start state of the block in P1 and
  that of the block in P1B all hold tagged values. A buffer entry keeps one pending bit per
  push, so a search returns the tag with the value.
* In every cycle the checks of P1 and P1B replace a placeholder of their own entry with the
  address they write. Every value read from the state in that cycle passes this bypass, and
  every register loads the replaced value, so a placeholder never outlives its check.
* A block that takes no entry leaves its index to the next block. Only a check whose summary
  took an entry replaces placeholders, so that C's placeholders at B's index wait for C.

The output ``top_addr`` takes only the P1B bypass. The P1 block's own placeholders can reach
the top only when an embedded push meets depth 63, and P1 overrides in that case, so P1's late
addresses stay off P0's path. In the case of the third review (B = ``call f; ...; call g``,
then C = g's tail) the top in the cycle of B's P1B is f's return address from the bypass, and
the block issued then returns to it without an override.

Overrides and repair
^^^^^^^^^^^^^^^^^^^^

Changes to the state are taken in this order, and each one squashes the stages behind it.

#. **Repair.** As before. Every stage is squashed.
#. **P1B override.** B's start state (held from A's P1 cycle) is restored and B's full actions
   are applied. The P1 block and P0's block are dropped. A cut after a trace miss of B is a P1B
   override with no actions, which leaves the state at B's start.
#. **P1 override.** As before. For the first block of a pair, ``p1_differs`` is set when A has
   any action at all, and the override drops B.
#. **Advance.**

The P1B check compares B's full actions with the whole pair summary: the number of embedded
pushes, the address left on top, the exit's action and its push address, and a push that meets
depth 63. P1B is the only check of B's return-stack actions, so it includes the exit. The
restored state after a repair and B's start state never hold a placeholder, and the checker
asserts both.

Commit
^^^^^^

Up to two committed blocks that pushed arrive in one cycle, on ``commit_valid`` for the older
and ``commit2_valid`` for the younger. The count is registered for one cycle as before, and then
both entries move to the commit stack in that cycle, the younger block's pushes written last.
Nothing is queued or dropped.

Buffer size
^^^^^^^^^^^

A block holds a buffer entry from its advance until its commit reaches the commit stack. Fewer
than 64 blocks can hold one at any time:

* 48 FTQ entries and one block that waits in P1 for FTQ room,
* the block in P1 or the pair in P1 and B's read stage (A holds no entry),
* the pair's second block in P1B,
* up to four committed blocks on their way (two in the FTQ's training read-out and two in the
  unit's registered count).

That is at most 55 entries, so the buffer keeps its 64 entries. The blocks in P0 hold none until
they advance.

Ports
^^^^^

The ports of ``lfe_ras`` that are new or changed are listed below. The others keep their
meaning.

=============================  =====  ===========================================================
Port                           Dir    Meaning
=============================  =====  ===========================================================
``top_addr``                   out    speculative top, with the P1B write of the same cycle
``adv_pair``                   in     with ``adv_valid``, P0 issues a pair and the summary is B's
``p1b_pcnt``, ``p1b_push``,    in     the full actions of B in its P1B cycle, as ``p1_*``
``p1b_op``, ``p1b_addr``,
``p1b_ptop``
``p1b_differs``                out    in B's P1B cycle, its full actions differ from the pair
                                      summary
``p1b_ovr_valid``              in     P1B override: restore B's start and apply ``p1b_*``, which
                                      wins over ``ovr_valid`` and ``adv_valid``
``commit_valid``,              in     the older and the younger of the blocks committed in this
``commit2_valid``                     cycle pushed
=============================  =====  ===========================================================

Checks of the return stack
^^^^^^^^^^^^^^^^^^^^^^^^^^

* The unit testbench issues single blocks and pairs at random, with wrong summaries, pair
  first blocks that carry an action, P1B overrides and cuts, overrides in P1 and P1B in one
  cycle, up to two commits per cycle, and repairs naming any FTQ block, a pair's first or second
  block included, with any number of its pushes kept. It compares the top and depth with a
  slot model in every cycle after the checks are driven, so the bypass is checked. Four seeds of
  100,000 cycles pass.
* The checker asserts that the state agrees slot by slot with a search of the buffer,
  placeholders included, in every cycle.
* The repair proof (bounded, depth 5) adds pairs with B's actions chosen at the advance, P1B
  checks, cuts and overrides, and two commits per cycle, against a stack rebuilt from commit.
* The buffer proof (k-induction, depth 3) runs 16 entries behind 4 FTQ blocks and a waiting
  block, with pairs, P1B and two commits per cycle, and proves that at most 6 entries beyond the
  held blocks are live.
* With the bypass of the top removed, the repair proof fails, so it reaches the case.
* Synthesis of the unit alone gives 138,890 cells, against 118,143 for the unit laid out in
  release 1.0. The tags widen every stack value by 9 bits.

Predictor arrays for two-ahead prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TAGE and the ITT serve two lookups per cycle, one from each read copy of their arrays. The
main lookup (``lk_*``, ``adv``, ``p1_*``) reads copy A as in release 1.0. The second lookup
(``lkb_*``, ``advb``, ``p1b_*``) reads copy B with the same hashes, the same P0 compare and
the same hold and P1 registers, so P1B sees exactly what P1 would see for the same block and
folds. The BTB has one copy, because it is read for first blocks only.

Second lookup of TAGE and the ITT
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- ``lk_ready`` covers both lookups. The second lookup reads only in a cycle with ``lk_ready``
  high, and ``lk_ready`` never depends on ``lkb_valid``, so next-PC select may gate
  ``lkb_valid`` with ``lk_ready`` as it gates ``lk_valid``.
- The second lookup has no priority input. A repair (``lk_prio``) must not present it.
- A training write goes to both copies of its bank in one cycle, so it waits while either
  lookup, or a P0 or P0B stage that holds its read data, uses that bank.
- A write that has waited one cycle lowers ``lk_ready`` for the next cycle when the main
  lookup wants its bank, as before. The second lookup's bank (from ``lkb_pc``) takes part in
  that decision only after the second lookup was among the causes of the wait, so an idle
  second lookup leaves every grant and ``lk_ready`` as in release 1.0. ``lk_ready`` is never
  low in two cycles running.
- The ITT's training reads use copy A only. Valid bits and TAGE's useful bits are flops and
  are read by both stages.

Training with two commits per cycle
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The FTQ hands over up to two committed blocks per cycle (``trn_*``, and ``trn2_*`` for the
younger). TAGE, the ITT and the BTB register both on entry and queue both in the same cycle,
the younger in the slot after the older. A queue drops an update only when it has no slot
left for it, and each drop raises its own pulse (``trn_drop_event`` for the older block,
``trn2_drop_event`` for the younger). The ITT takes the younger block alone when only that
block ends in an indirect jump. TAGE's allocation register steps once per committed block,
so the younger block takes the value after one step. Aging counts both blocks.

Ports added
^^^^^^^^^^^

========  ================================================================================
Unit      Ports
========  ================================================================================
TAGE      ``lkb_valid``, ``lkb_pc``, ``lkb_fold``, ``advb``, ``p1b_pred``, ``p1b_meta``,
          ``trn2_valid``, ``trn2_pc``, ``trn2_fold``, ``trn2_cond_valid``,
          ``trn2_cond_taken``, ``trn2_cond_pred``, ``trn2_meta``, ``trn2_drop_event``
ITT       ``lkb_valid``, ``lkb_pc``, ``lkb_fold``, ``advb``, ``p1b_kill``, ``p1b_hit``,
          ``p1b_target``, ``p1b_meta``, ``trn2_valid``, ``trn2_pc``, ``trn2_fold``,
          ``trn2_target``, ``trn2_meta``
BTB       ``trn2_valid``, ``trn2_blk``, ``trn2_drop_event``
========  ================================================================================

RAM macros
^^^^^^^^^^

The second copies add 30 macros to the 78 of release 1.0. Areas are the macro outlines of the
PDK's abstracts (``fakeram_512x8`` is 4.18 x 42.0 um, ``fakeram7_64x256`` is 33.25 x 46.8 um).

==================  ======================================  ========================  ===========
Array               Organization                            Macros                    Area (um2)
==================  ======================================  ========================  ===========
TAGE base, copy B   2 banks x 1,024 x 8                     4 x ``fakeram_512x8``     702
TAGE T1 to T6, B    6 tables x 2 banks x 512 x 16           24 x ``fakeram_512x8``    4,213
ITT, copy B         2 banks x 64 x 256                      2 x ``fakeram7_64x256``   3,112
Total added                                                 30                        8,028
==================  ======================================  ========================  ===========

Trace cache for two-ahead prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trace cache serves two lookups and two line reads in every cycle. We keep one set of line
state (valid bits, source records, folds, paths, replacement trees and disagreement counts) in
flops and give the tag/descriptor array and the data array a second read copy each. The first
lookup and the first read use copy A as in release 1.0. The second lookup (``lkb_*``) checks the
second block of a pair at P1B on copy B, and the second read (``rdb_*``) fetches the younger of
two trace blocks that the fetch sequencer takes in one cycle. A fill writes both copies in the
same cycle, so the copies always hold the same words.

Second trace lookup
^^^^^^^^^^^^^^^^^^^

The second lookup is a second instance of the lookup and selection logic on copy B, with its
own P0 and P1B registers. It has the timing of the first: the set is read in the cycle of
``lkb_valid``, compared in P0, and the result is on the ``p1b_*`` outputs from the cycle after
``advb`` until the next ``advb``. The outputs mean exactly what the ``p1_*`` outputs mean.

===================  =========  ============================================================
Port                 Direction  Meaning
===================  =========  ============================================================
``lkb_valid``        in         second lookup of the start on ``lkb_pc``
``lkb_pc``           in         start of the second block
``advb``             in         the block in P0B moves to P1B
``p1b_pred``         in         TAGE predictions for the block in P1B
``p1b_hit`` ...      out        selection of the block in P1B, as ``p1_hit`` to ``p1_exit_end``
===================  =========  ============================================================

``lk_ready`` covers both lookups and is high outside reset. A lookup is never refused, because
the tag RAMs are split by way. A tag write takes the RAMs of its way in both copies, and the
lookups of that cycle read the other seven ways of their own copy and leave the written way out
of their compare.

The second lookup differs from the first in three points:

- It has no ``lk_prio``. It never starts the write hold, and the writer does not wait for it.
- A matching line whose disagreement count is full makes the second lookup miss, but starts no
  miss run and clears no count. The pair is then cut after its first block, the second block
  is looked up again as a first block, and the run starts there.
- Its hits touch the replacement tree and the disagreement counts in the cycle after their
  first P1B cycle, as the first lookup's do. When both touch in one cycle, the second lookup's
  touch is applied first, because its block is the older of the two.

A candidate of the block in P1B that is cleared, killed or has its tag rewritten is put in
``chg_vec`` from that cycle until the next ``adv``, so the FTQ marks the entry written for the
block. It leaves the vector at the next ``adv`` even when no pair follows, because a line held
there would mark every entry written for it and fail every read of it, and fetch would then loop
between the name-mismatch redirect and the block's own redirect. The checker asserts that in
the cycle after an ``adv`` the vector holds only that cycle's kills, clears and tag write.

Second data read
^^^^^^^^^^^^^^^^

The second read has the ports of the first with a ``rdb_`` prefix (``rdb_valid``, ``rdb_set``,
``rdb_way``, ``rdb_name``, ``rdb_mark``, ``rdb_ok``, ``rdb_uops``) and the same timing and
checks. It reads copy B, compares the stored name with ``rdb_name`` and tests the shared valid
bit in the cycle its data arrives. A kill, fence.i, L2 invalidation or TC_DISABLE clears that
bit, so a line killed, fenced or invalidated between P1 (or P1B) and delivery fails the read on
whichever copy reads it. A line in the change vector in the read cycle fails as well.

Fetch reads keep priority on the data array. The writer writes both data copies in one cycle
in which neither read is presented, so a read is never refused or delayed and
``rd_conflict_event`` is tied to 0. The write hold after a prioritised lookup also ends when the
held line is read on the second port.

Trace-cache copies
^^^^^^^^^^^^^^^^^^

Every copy sits behind ``lfe_ram_1rw`` with the shapes of copy A. The macro areas are those of
the ASAP7 fakeram LEF views (``fakeram7_64x256`` 33.25 x 46.8 um, ``fakeram7_256x256``
33.25 x 84.0 um).

=======================  ==============================  ==================================  ============
Array                    Organization                    Macros                              Macro area
=======================  ==============================  ==================================  ============
tag/descriptor, copy A   8 ways x 64 sets x 512 bits     16 x ``fakeram7_64x256``            24,898 um2
tag/descriptor, copy B   8 ways x 64 sets x 512 bits     16 x ``fakeram7_64x256``            24,898 um2
data, copy A             512 lines x 1,024 bits          8 x ``fakeram7_256x256``            22,344 um2
data, copy B             512 lines x 1,024 bits          8 x ``fakeram7_256x256``            22,344 um2
=======================  ==============================  ==================================  ============

The second copies add 24 macros and 47,242 um2 of macro area, so the trace cache holds 48
macros (94,483 um2). The floorplan places the first data row of both copies on the left edge
and the second on the right edge, with the tag RAMs of ways 0 to 3 (both copies) inside the
left columns and those of ways 4 to 7 inside the right ones. The layout bounds the clock
tree's skew to 50 ps, because without a bound the tree builder clocked the tag RAMs about
350 ps ahead of the registers and hold repair could not close the difference.

The layout flow's synthesis of the trace cache alone, with the second copies, gives 177,639
cells (31,116 registers) and 116,639 um2 with the macros, and its estimate with layout wires
meets 2.5 ns with 1 ps to spare. The latest path runs from ``kill_set`` to ``kill_event``
through the 512-line kill compare, which the second copies do not change.

Checks of the trace cache
^^^^^^^^^^^^^^^^^^^^^^^^^

The unit testbench drives both lookups and both reads from their own random stream, so the
named tests that leave the second ports idle see the traffic they saw before. The model checks
every ``p1b_*`` output, ``rdb_ok`` and ``rdb_uops`` as it checks the first port's. The random
seeds run the second ports in most phases, and two tests aim at pairs:

- ``pair_self`` runs bursts in which both lookups name one start and both reads fetch its line
  in every cycle, as a loop line that pairs with itself does. It must reach 16 cycles in a row
  with both P1 and P1B hitting the same line, both reads of one line succeeding in one cycle,
  and a tag write beside both lookups.
- ``pair_inval`` aims kills, L2 invalidations and fence.i at lines named by pending entries of
  both lookups and reads those lines with the FTQ's mark left off. It must see a refused read
  for each of the three events on a line of each lookup, and reads of each lookup's lines on
  each copy.

The checker asserts the second port's read and freshness rules, P1B stability, that a P1B hit
names the looked-up start, and that ``rd_conflict_event`` never rises. The invalidation proof
reads both data copies and checks that neither read returns a watched micro-op after its fence,
clear or kill.

FTQ with two-ahead prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~


FTQ ports
^^^^^^^^^

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``s_redirect_*``           in     top-level redirect port, registered here
``s_commit_valid``,        in     top-level commit port, up to two entries per cycle
``s_commit_ftq_idx``,
``s_commit_second``
``bpu_wr_valid/ready``,    in     older write of the cycle (ready is low when full or while
``bpu_wr_blk``                    repairing)
``bpu_wr_fall``            in     the block's exit fall-through, kept for commit
``bpu_wr_take``            in     fetch takes the older written block (trace bypass)
``bpu_wr2_valid/ready``,   in     younger write of the cycle, only with ``bpu_wr_valid`` (ready
``bpu_wr2_blk``,                  is low unless two entries are free, and while repairing)
``bpu_wr2_fall``
``fetch_valid``            out    an unfetched entry exists
``fetch_ready``            in     F0 takes it
``fetch_idx``,             out    the oldest unfetched entry
``fetch_blk``
``fetch2_valid``           out    a second unfetched entry exists behind it
``fetch2_ready``           in     F0 takes it too, only with ``fetch_ready``
``fetch2_idx``,            out    the entry after the fetch head
``fetch2_blk``
``pf_valid``, ``pf_idx``,  out    prefetch pointer read port
``pf_blk``
``pf_ready``               in     the prefetcher takes the entry
``dec_rdr_*``              in     decode redirect from predecode (valid, idx, slot, at, pc,
                                  target, end_hoff, taken, kind)
``trc_rdr_valid/idx``      in     trace name-mismatch redirect from fetch
``tc_chg_vec``             in     trace lines killed, cleared or rewritten in this cycle
``rep_*``                  out    repair, see ``lfe_npc``
``rep_idx``,               out    the named entry, slot and whether the slot is squashed, for the
``rep_slot``, ``rep_at``          fill unit
``trn_valid/blk``,         out    older committed entry of the cycle, for training
``trn_fall``
``trn2_valid/blk``,        out    younger committed entry of the same commit cycle, only with
``trn2_fall``                     ``trn_valid``
=========================  =====  ===============================================================

Two writes per cycle
^^^^^^^^^^^^^^^^^^^^

The BPU writes up to two blocks per cycle. P1 writes the first block of a pair, or a block
issued alone, on the older port at the end of its cycle. In the next cycle P1B writes the pair's
second block B on the older port and P1 writes the following block C on the younger one, so B
is always older than C. Each block gets its own entry, with its own history snapshot and return
stack checkpoint.

* ``bpu_wr_ready`` keeps its meaning of room for one entry, and ``bpu_wr2_ready`` means room
  for two. Both are low in a repair cycle.
* The younger write is taken only together with the older one. When exactly one entry is free,
  the older block is written alone and the younger one is refused, so next-PC select offers it
  again on the older port in a later cycle.
* ``bpu_wr2_valid`` without ``bpu_wr_valid`` is ignored, and the checker flags it.
* The trace bypass (``bpu_wr_take``) stays on the older write. A younger block written in the
  same cycle becomes the fetch head.
* ``tc_chg_vec`` marks a block on either port as it is written, in the same way as the
  unfetched entries.

Two fetch hand-offs
^^^^^^^^^^^^^^^^^^^

The fetch sequencer may take the head and the entry after it in one cycle. ``fetch2_valid``
is high when the entry after the head is written and no repair is applied, and
``fetch2_ready`` counts only with ``fetch_ready``. The second read uses the one-hot fetch index
rotated by one place, so it needs no index decode either, and a double take rotates the copy
by two places.

The prefetch pointer stays between the fetch pointer and the youngest entry. When fetch moves
by two and prefetch sits on the head or on the entry after it, prefetch moves to the new head.

Two commits per cycle
^^^^^^^^^^^^^^^^^^^^^

``s_commit_second`` retires the entry after the oldest one in the same cycle. A second commit
is ignored when that entry was never fetched, and the checker flags it, as for the first. Both
committed entries are read out for training one cycle after the commit edge, the older on
``trn_*`` and the younger on ``trn2_*``. A redirect sampled at the commit edge that names either
entry corrects the read-out as it does for one commit.

Commit still goes before a redirect in the same cycle. With two commits the redirect may name
only the younger of the two (or a later entry), because naming the older one would squash an
entry that commits. The checker asserts this rule at the port.

Redirects and pairs
^^^^^^^^^^^^^^^^^^^

A redirect names one entry, whichever port wrote it. Truncation, the rewrite of the exit and
its records, the history pairs, the return-stack action and the trace marks work on the named
entry alone, as before. A redirect that names A therefore squashes B and everything younger,
and a redirect that names B keeps A. Because B's snapshot is the state after A, a repair at
any slot of B restores exactly B's start.

Storage and timing
^^^^^^^^^^^^^^^^^^

The entries stay 48 flops deep. The change adds a second write port (every entry selects
between the two write buses), a second fetch read (a one-hot AND-OR over the 48 entries, in
parallel with the first), and a second training read. ``bpu_wr2_ready`` and ``fetch2_valid``
depend only on the pointers and the repair source, like their first-port twins, so neither
adds a path from another unit's valid to a ready.

Trace delivery of two blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fetch sequencer can take the FTQ head and the entry after it in one cycle when both are
trace blocks. We read the head from the first copy of the trace data array (``tc_rd_*``) and
the second entry from the second copy (``tc_rdb_*``), so the two reads never meet on one
array. Both groups are formed in the next cycle and written into the micro-op queue together,
the head's micro-ops first.

The second entry is taken (``fetch2_ready``) when all of the following hold:

* The head is taken for a trace read in the same cycle, by the rules of `Trace delivery`_.
  The bypass of a block that P1 writes in this cycle never pairs.
* The FTQ offers the entry after the head (``fetch2_valid``) and it is a trace block.
* The queue has room for sixteen micro-ops, plus eight for every trace read of the previous
  cycle and eight for a group in F3.
* ``PAIR_DISABLE`` and ``TC_DISABLE`` are both clear.

The two entries need not have been predicted as a pair. Any two trace blocks that are
consecutive in the FTQ go together, which also lets fetch catch up after a stall.

**Packing.** Each read keeps its own index, lane masks, exit and ``TPARTIAL`` for cycle R+1, and
forms its lanes exactly as a single read does. The second block's lanes are placed behind the
first block's last lane, so the trace group is up to sixteen lanes packed from lane 0. The
first block's length is a register, so only the read data passes through the lane select. Two
``lfe_decode`` instances decode lanes 0 to 7 and 8 to 15.

**Name mismatch.** The second block is written only when both reads are good. When the first
read fails, neither block is written, and the name-mismatch redirect names the first block,
whose repair squashes the second. When only the second read fails, the first block is written
and the redirect names the second. Either way exactly one ``trc_rdr_valid`` is raised, in R+2.

**Fill unit.** ``lfe_tfill`` takes the FTQ index of both blocks written in a cycle
(``tr_valid``/``tr_idx`` and ``tr2_valid``/``tr2_idx``) into its set of entries delivered from
the trace cache after the open line, so a repair naming either block keeps the line.

New ports of ``lfe_fseq``:

==================================  ======  ===============================================
Port                                Dir     Meaning
==================================  ======  ===============================================
``fetch2_valid/idx/blk``            in      entry after the FTQ head
``fetch2_ready``                    out     that entry is taken with the head
``pair_disable``                    in      ``PAIR_DISABLE`` or ``TC_DISABLE``, one block per cycle
``tc_rdb_valid/set/way/name/mark``  out     second trace data read, on the second copy
``tc_rdb_ok``, ``tc_rdb_uops``      in      its result, one cycle later
``trace_pd_valid/lane``             out     trace group of up to sixteen lanes, both blocks
``trace2_valid``, ``trace2_idx``    out     the second block is written into the queue
``block2_event``                    out     ``block_event`` for the second block
``tc_hit2_event``                   out     ``tc_hit_event`` for the second block
``tc_partial2_event``               out     ``tc_partial_event`` for the second block
==================================  ======  ===============================================

Micro-op queue
~~~~~~~~~~~~~~

The queue holds 48 micro-ops (``LFE_UOPQ_DEPTH``) and takes up to sixteen per cycle
(``LFE_UOPQ_IN``), a decoded group of up to eight or a trace group of up to sixteen. Rename
stays eight lanes wide, all or nothing, as before.

* The storage is sixteen banks of three rows. Position ``p`` lives in bank ``p mod 16``, so
  sixteen consecutive writes and eight consecutive reads each touch a bank at most once.
* A position is a row and a bank. The row wraps at three, so the depth need not be a power
  of two, and the occupancy is kept in its own counter rather than taken from the pointers.
* The output register still holds copies of the oldest entries, and the first group after a
  flush still goes straight into it, so the redirect bounds are unchanged.

The lane select of lanes 0 to 7 is chosen by that lane's bit of ``in_valid``, which comes from
a register. Lanes 8 to 15 only come from the trace group. The late trace valid drives only the
counts.

Registers
~~~~~~~~~

``lfe_regs`` gives ``pair_disable`` (``CTRL`` bit 1, reset 0) beside ``tc_disable``. The top
drives the pair input of next-PC select and of the fetch sequencer with ``PAIR_DISABLE`` or
``TC_DISABLE``, since only trace blocks pair.

=====================  ========================================================================
Counter                Event
=====================  ========================================================================
``BLOCKS``             ``block_event`` plus ``block2_event`` of ``lfe_fseq``, up to two a cycle
``TC_HITS``            ``tc_hit_event`` plus ``tc_hit2_event``, ``TC_PARTIAL`` likewise
``PAIRS``              ``pair_event`` of ``lfe_npc``
``P1B_OVERRIDES``      ``p1b_override_event`` of ``lfe_npc``
``LK_CONFLICTS``       ``lk_conflict_event`` of ``lfe_npc``
``TC_RD_CONFLICTS``    ``rd_conflict_event`` of ``lfe_tcache``
=====================  ========================================================================

Every counter already adds a registered step of up to four bits, so the two-block events need
no change to the counter itself. ``UOPS`` still counts the rename side, at most eight a cycle.

Top level
~~~~~~~~~

``lfe_top`` takes ``s_commit_second`` to the FTQ and connects the FTQ's second write, fetch and
training ports, the trace cache's second lookup and second read, and the events above. The
observation points of the second block come from the fetch sequencer: ``trace_wr2`` and
``trace_ftq_idx2`` are ``trace2_valid`` and ``trace2_idx``, ``block_taken2``, ``trace_hit2`` and
``trace_partial2`` its second-block events, and ``trace_uops`` counts both blocks' lanes (five
bits). ``pair``, ``p1b_override`` and ``rd_conflict`` are the events of next-PC select and the
trace cache.

Fetch blocks
------------

A window block starts at any 2-byte-aligned PC (A) and lies in A's 32-byte window W (the
*window base* is ``A & ~31``). Its end is given in halfwords from W by ``end_hoff`` (1 to 17):
the block holds every instruction that starts at or after A and ends at or before
``W + 2 * end_hoff``. ``end_hoff = 17`` means the last instruction starts at ``W + 30`` and
straddles into the next window, and then F0 issues two requests for the block (the window and
the continuation ``W + 32``, whose first two bytes are the upper half). A block has at most 16
instructions and at most three conditional branches. It ends at its first predicted taken
transfer, at its third conditional branch, or at the window end. ``taken`` says the last
instruction is a predicted taken transfer of ``kind``, and ``next_pc`` is the predicted start of
the following block (the exit target, or ``W + 2 * end_hoff`` when not taken).

A trace block is a full or partial hit in the trace cache. It names the line by set and way,
delivers the line's first ``TLEN`` micro-ops, and carries the line's name (its path and the
start) so that fetch can check that the line is still the one P1 picked.

Without a micro-BTB hit P0 predicts ``end_hoff = 16``, not taken, ``next_pc = W + 32``.

Instruction positions inside a block are slots, numbered from 0 in program order. In a trace
block the slot is the line position.

The FTQ entry (``LFE_BLK_*``) holds these fields.

============  ======================================================================
Field         Meaning
============  ======================================================================
``START``     block start A
``NEXT``      predicted start of the next block
``END``       window block: ``end_hoff``; trace block: the exit instruction's end
              address bits [4:1] with a zero bit 4
``TAKEN``     the exit is a predicted taken transfer
``KIND``      exit kind (``LFE_XFER_*``), ``NONE`` when the block ends without one
``HPTR``      history ring pointer at the block start
``HBITS``     the pairs the block appends, first pair in bits [1:0]
``HCNT``      number of pairs, 0 to 3
``FOLD``      folded histories at the block start, six tables of
              ``{tag fold B (8), tag fold A (9), index fold (10)}``, index fold lowest
``RAS``       return-stack checkpoint at the block start
``UHIT``,     the micro-BTB hit in P0 and its entry (information only)
``UIDX``
``XREC``      up to three transfer records in program order (below)
``META``      training metadata of TAGE, the BTB and the ITT
``TRACE``     trace block
``TSET``,     the trace line, its number of delivered micro-ops (1 to 8), its path and
``TWAY``,     whether the hit is partial; zero in a window block
``TLEN``,
``TPATH``,
``TPARTIAL``
``TMARK``     the named line was killed or rewritten after P1 picked it
============  ======================================================================

A transfer record holds every predicted transfer of the block, the exit included, in program
order from record 0: ``valid``, ``pos`` (the end in halfwords from W in a window block, the slot
in a trace block), ``kind``, ``taken`` (the predicted direction) and ``hbits`` (the pair of the
taken direction). In a window block only the exit can be taken, so the records before it are
conditional branches predicted not taken. The exit of a trace block sits at slot ``TLEN - 1``.

Predecode check
---------------

F2 works out the real block from the bytes and compares it with the prediction. The real block
ends at the first of: a ``jal`` (always taken, target known); the predicted exit, if the
instruction ending exactly at ``end_hoff`` is a transfer of the predicted kind (a predicted
conditional branch keeps its predicted direction, and ``jalr`` kinds keep the predicted target);
the end of the window. On any difference in end, direction, kind, or direct target, F2 raises a
decode redirect of kind *Branch* at the real last instruction, with the real next PC. Its
micro-op lanes already carry the corrected prediction.

When the real last instruction straddles and the block has no continuation (``end_hoff`` below
17), F2 raises a decode redirect of kind *At* at that instruction, with that instruction's PC as
the target, and trains the block as ``end_hoff = 17``, not taken. A ``jalr`` of any kind that P1
did not predict ends no block in F2, because predecode does not know its target. It is left to
the back end.

A decode redirect leaves predecode as a registered message in the cycle after detection. From
detection until the FTQ repair, predecode drops every bundle it pops.

The rules of F2 in detail:

* The block's instructions start at ``start_pc`` and follow each other (16 bits when the low two
  bits are not ``11``, else 32). More than eight instructions take two cycles, the first eight in
  the first. A group never mixes two blocks. A group is emitted only when the micro-op queue has
  at least 16 free entries.
* ``pred_taken`` and ``pred_target`` of every lane describe the path the front end follows after
  the instruction. The block's last instruction carries the corrected exit prediction (taken and
  target, or not taken and ``pc + len``). Every other lane has ``pred_taken = 0`` and
  ``pred_target = pc + len``.
* A decode redirect carries the FTQ index, the slot of the real last instruction, ``at``, its
  PC, the real next PC as target, and the corrected ``end_hoff``, direction and kind.
* When ``end_hoff`` is 17 the lower half of the straddling instruction is held in a carry
  register and completed with the first two bytes of the continuation bundle. When the real last
  instruction straddles but no continuation follows, F2 raises an *At* decode redirect at that
  instruction (target its own PC, ``end_hoff = 17``, not taken, kind ``NONE``) and does not emit
  it. When ``end_hoff`` is 17 but the real block ends earlier, the redirect is the usual one and
  the continuation is dropped.
* A bundle with a fault on the block's first window emits one lane (``pc = start_pc``, slot 0,
  the fault, ``pred_target = pc``) and raises no redirect. A continuation with a fault emits the
  straddling instruction with the fault, ``exc_upper = 1`` and ``pred_target = pc + 4``.
* A reserved or illegal compressed encoding is passed to decode with the raw 16 bits
  zero-extended and ``rvc = 1``, and decode tags it illegal.
* The trace-source sideband of a group that completes a straddling instruction names the
  continuation's location. It is valid only when both halves came from installed lines, and the
  group is unfit when the halves come from different locations, because a group records one
  source. A kill in the current cycle that matches the group held for F3 also makes it unfit,
  because the queue writes that group at the end of the cycle.

Trace delivery
--------------

A trace block is delivered with one read of the trace data array and no ITLB or I-cache
access. The fetch sequencer takes it from the FTQ head when the following all hold:

* F0, F1, the fetch buffer and predecode hold no older window block, no continuation is
  pending, and no fault has stopped fetch. F3 may still hold the last group of the block
  before, because the queue writes that group one cycle ahead of the trace micro-ops.
* The queue has room for eight micro-ops, plus eight for a trace group read in the previous
  cycle and eight for a group in F3.
* No flush (``be_flush`` or ``rep_valid``) is active.

Micro-ops therefore enter the queue in FTQ order, and a decoded group and a trace group never
arrive in the same cycle. A window block behind a trace block goes to F0 as usual and reaches
the queue at least three cycles after the trace group.

**Bypass.** When fetch holds no block and the FTQ has no unfetched entry, the trace block that
P1 writes in this cycle is read at once, and ``bpu_wr_take`` tells the FTQ that fetch took it.
Its index is the FTQ's fetch index, which equals the write index when nothing is unfetched.
After a redirect this gives the trace-hit path below, which meets the specification's limit of
5 cycles.

==========  ======================================================================
Edge/cycle  Work
==========  ======================================================================
edge 0      back-end redirect sampled, fetch pipeline and queue flushed
cycle 1     FTQ repair, next-PC select, ``pc_reg`` loaded at edge 1
cycle 2     P0, trace tag compare
cycle 3     P1 selects the trace line, writes the FTQ and drives the data-array read
cycle 4     data out, micro-ops formed and decoded into the queue's output register
edge 5      first micro-op transfers
==========  ======================================================================

**Read.** The read (cycle R) sends the entry's set and way, its name ``{TPATH, start[63:1]}``
and its ``TMARK``. A line changed in cycle R itself fails the read in the trace cache, so a
block taken by bypass needs no mark of its own. The entry's index, lane masks, exit and
``TPARTIAL`` are registered for cycle R+1.

**Micro-ops.** In R+1 lane ``i`` below ``TLEN`` becomes a micro-op with the stored PC, instruction
and ``rvc`` bit, the entry's index, slot ``i`` and no fetch exception. The last lane carries the
entry's exit (``TAKEN`` and ``NEXT``). Every other lane is followed by lane ``i+1`` on the path
the line recorded, so its ``pred_target`` is that lane's PC, and ``pred_taken`` is set when an
``XREC`` record with ``pos = i`` is valid and taken. A second ``lfe_decode`` decodes the group,
and the queue writes it at the end of R+1 unless ``be_flush`` or ``rep_valid`` is high then.

**Name mismatch.** When ``rd_ok`` is low in R+1 (the valid bit was clear, the name copy differed
or the entry was marked), no micro-op is written and ``trc_rdr_valid`` with the entry's index
goes to the FTQ in R+2. The FTQ removes the entry, restarts at its start with trace lookup
suppressed for one block, and raises ``rep_valid``, which also drops a trace group read in R+1.
Blocks taken by fetch in R+1 are flushed by that repair.

**Fill stream.** The fill unit sees every decoded group as it enters the queue (``fl_valid``,
``fl_uop``, the trace-source sideband and ``fl_unfit``). ``fl_gap`` is set by every trace group
written into the queue and cleared by the next decoded group, so the fill unit never joins the
micro-ops on both sides of a trace block into one line.

**Trace clear.** ``fence_clear`` (fence.i or sfence.vma accepted) and a rise of ``tc_disable``
mark everything in F0 to F3 unfit in that cycle: every held bundle of the fetch buffer, the
bundle pushed from F1, the lookup in F0 (through a one-cycle flag that its push in F1 reads),
the predecode carry, the group emitted by F2 and the group in F3. A lookup in F0 in that cycle
may use the translation or the bytes that the fence removes.

Flush and repair signals
------------------------

===================  ========================================================================
Signal               Meaning
===================  ========================================================================
``be_flush``         ``s_redirect_valid`` at the port, clears F0 to F3, the fetch buffer,
                     predecode state and the micro-op queue at that edge
``rep_valid``        from the FTQ, the cycle in which a registered back-end redirect, decode
                     redirect or trace name-mismatch redirect is applied. F0, F1, the fetch
                     buffer and a trace group read in the previous cycle are dropped at its
                     edge.
``rep_*``            target, corrected entry, snapshot to restore, history pairs and
                     return-stack action to apply, trace suppression (see `lfe_npc`_)
===================  ========================================================================

When a back-end redirect and a decode redirect are registered in the same cycle, the back-end
redirect wins and the decode redirect is dropped, because ``be_flush`` one cycle earlier already
cleared predecode. Both win over a trace name mismatch.

Unit interfaces
---------------

Widths and field layouts are in ``rtl/lfe_defs.vh``. ``blk`` buses use the ``LFE_BLK_*``
layout, predecoded lanes the ``LFE_PDI_*`` layout and micro-ops the ``LFE_UOP_*`` layout.
Every unit has ``clk`` and ``rst_n``.

lfe_npc
~~~~~~~

``lfe_npc`` holds P0 and P1. It owns the micro-BTB, the history ring, the folded histories and
the block formation of P1 (``lfe_npc_p1``), and it instantiates ``lfe_btb``, ``lfe_itt``,
``lfe_tage`` and ``lfe_ras``. The micro-BTB is kept in ``lfe_ubtb``, the folds in ``lfe_hist``
and the commit fan-out in ``lfe_npc_trn``. The pipeline control and the stage registers stay in
``lfe_npc``, while its glue logic is split into ``lfe_npc_p0`` (P0 prediction and pair issue),
``lfe_npc_learn`` (pair learning and the micro-BTB pair writes), ``lfe_npc_ring`` (next history
ring and pointer), ``lfe_npc_acts`` (return-stack actions of a repair and of commits) and
``lfe_npc_ftq`` (the two FTQ write ports). The predictor parts stay direct children of
``lfe_npc``, because layout by parts takes them from there.

=====================  =====  ===================================================================
Port                   Dir    Meaning
=====================  =====  ===================================================================
``rep_valid``          in     repair this cycle
``rep_none``           in     the redirect named no entry
``rep_snap_valid``     in     ``rep_blk`` and ``rep_hist_ptr`` carry a snapshot to restore
``rep_target``         in     next fetch PC
``rep_train``          in     train the micro-BTB with ``rep_blk`` (window blocks only)
``rep_blk``            in     corrected block, with the snapshot fields of the named entry
``rep_hist_ptr``       in     history pointer to restore
``rep_hist_cnt``,      in     pairs to append after restoring, first pair in bits [1:0]
``rep_hist_bits``
``rep_ras_op``,        in     return-stack action at the redirect slot (1 push, 2 pop, 3 pop then
``rep_ras_addr``              push) and the push address
``rep_tc_suppress``    in     the first block after the repair does not use a trace hit
``ftq_wr_valid``       out    P1 block ready
``ftq_wr_ready``       in     FTQ not full
``ftq_wr_blk``         out    block
``ftq_wr_fall``        out    address after the block's exit instruction (push address)
``trn_valid``,         in     committed entry and its fall-through, for training
``trn_blk``,
``trn_fall``
``tc_lk_*``,           out    trace tag lookup in cycle N and the move to P1, as for the
``tc_adv``                    other arrays (``tc_lk_ready`` is an input)
``tc_pred``            out    TAGE's predictions for the block in P1
``tc_hit`` ...         in     trace selection for the block in P1 (hit, partial, way, set, len,
``tc_exit_end``               path, records, exit kind, direction, next, fall and end)
``tc_xret``            in     return address of each record of kind ``CALL``, zero for others
``override_event``     out    P1 overrode in this cycle
=====================  =====  ===================================================================

Micro-BTB
^^^^^^^^^

The micro-BTB has 64 entries in flops, fully associative and tagged with the block start
``VA[63:1]``. An entry holds the exit's end, kind, taken bit, 2-bit counter and target (or a
trace block's next start), the exit's fall-through, its end address bits [4:1], the pair of the
taken exit, the pairs before the exit (0 to 3), a trace bit and the block's return-stack
summary. Each entry also has a repaired mark (below). Only the valid bits, the repaired marks
and the replacement pointer are reset.

The summary describes the embedded calls of a trace block (`Return stack`_). It has two fields.

* ``PCNT``, the number of embedded pushes (0 to 3). Window entries hold 0.
* ``PTOP``, the address left on top by the block's own embedded pushes. It is the last embedded
  push when the exit has no stack action, the second-to-last when the exit is a ``RET`` after
  two or more embedded pushes, and zero in every other case.

A taken ``RET`` or ``CORET`` exit of an entry with ``PCNT`` above 0 is a *return to own push*.
Its target is the block's last embedded push, which the entry stores as its next PC.

On a hit P0 predicts taken when the kind is conditional and the counter is 2 or 3, or when the
kind is not conditional and the taken bit is set. The next PC is the return-stack top for a
taken return (``RET``, ``CORET``) that is not a return to own push, the stored target for
another taken exit or any trace block, and the stored fall-through otherwise. The pairs are the
stored ones before the exit, then the exit's when it is taken. A return that takes the stack
top hashes its pair from the stored end bits and the top, and every other exit uses the stored
pair. P0 applies the summary to the return stack: ``PCNT`` pushes, then the exit's action when
the exit is taken, which pushes the stored fall-through for a call. Every embedded push other
than the one left on top takes a zero address in P0, and P1 writes the real ones. Without a hit the block is
sequential to the window end.

Repair training takes the corrected block of a repair that trains (``rep_train``) when it is a
window block. A block whose end does not lie after its start is never written. When a window
entry for the start exists with the same end and kind, a conditional exit moves the counter up
on taken and down on not taken, saturating at 3 and 0, and a not-taken update keeps the stored
target and its pair. Every other update rewrites the entry whole: the counter becomes 2 for a
taken conditional exit, 1 for a not-taken one, and 3 or 0 (taken or not) for other kinds, and
the summary becomes zero. A start without an entry takes the slot named by a round-robin pointer, which is 0 after reset and
advances on every new allocation.

A repair that trains a trace block whose exit is a taken ``JALR`` or ``ICALL`` corrects the
stored trace entry of the same start in place, when the entry holds the same exit kind and the
same end address bits [4:1]. Only the next start and the exit's pair are written. P1 takes the
micro-BTB's next start as the target of such an exit when the ITT misses, so without this a
wrong target written by an override would stay until the ITT learns the exit.

An override writes the final block of P1 into the entry that P0 hit, or into a new one taken as
above. The counter is set as for a new entry, a trace block keeps its pairs before the exit and
the entry takes the block's summary, so that back-to-back trace hits cost no bubble. Training written in a cycle is seen by P0 in the
next cycle.

Every repair training write sets the entry's repaired mark, and every write from P1 clears it.
P1 also clears it when the block it writes came from a marked window entry that the BTB does not
contradict (`P1 block`_). The mark is there because the BTB learns only from commits. An entry
that a repair removes (an At at slot 0, such as the straddler of a decode At) never commits, so
without the mark P1 would override the restarted block back to the stale BTB block, predecode
would raise the same redirect, and fetch would never get past the block.

History
^^^^^^^

The history ring is ``ghist_ring_reg`` (``LFE_GHIST_LEN`` bits) with write pointer
``ghist_ptr_reg``. A pair is two bits, written at the pointer (``h[0]`` first), and the pointer
then advances by two. The observation checker reads the newest ``LFE_GHIST_OBS_W`` bits below
the pointer. A block's ``HPTR`` is the pointer before its own pairs.

``lfe_hist`` keeps one folded history of each width for each TAGE table t, of length L
(``LFE_TAGE_HLEN_t``): history bit i, counted from 0 for the newest, is XORed into bit
``i mod w`` of the w-bit fold, for the 10-bit index fold and the 9-bit and 8-bit tag folds. One
bit enters by rotating the fold left by one, XORing the new bit into bit 0 and the bit leaving
the history (written L bits earlier, read from the ring) into bit ``L mod w``. The ring is long
enough that these bits are never overwritten while a block that needs them is in flight. Reset
empties the history, and every fold is zero.

One update per cycle applies up to three pairs to a base state with the same logic:

* A repair restores its snapshot (the named entry's, or for a repair that names no entry the
  oldest uncommitted entry's, then the block in P1's, then the current state) and appends
  ``rep_hist_cnt`` pairs.
* An override restores the start of the block in P1 and appends its final pairs.
* An advance appends P0's pairs for the block moving to P1.

The lookup of cycle N presents the state after this update. The ring is written at the same
edge. Every ring position compares its distance from the override's start and from the start
of a repair or advance on its own, and the override then picks between the two written values,
so that its late pairs never steer the position decode. The override's pairs settle late in P1, so ``lfe_hist`` forms the override's folds and
the folds of a repair or an advance side by side, and the override selects between them last,
just ahead of the array hashes. The repair or advance reads its leaving bits from the ring in
the update cycle. The override's leaving bits are read when its block enters P1 and held in a
register (``ovr_leaving_reg``, 36 bits), which keeps the ring select behind the block's
pointer off the override path. The block waits in P1 for at most the cycles until the FTQ
takes it, and every write of that time lands at or ahead of its pointer, so the held bits
equal the ring's.

Return stack
^^^^^^^^^^^^

A block's return-stack actions are taken in slot order. Every embedded call (a valid transfer
record of kind ``CALL`` at a slot before the block's last micro-op) pushes its return address,
and the exit then applies its own action when it is taken: ``CALL`` and ``ICALL`` push the exit
fall-through, ``RET`` pops, ``CORET`` pops and then pushes the fall-through. Each action follows
the stack rule of *History and return stack* in the interface specification on its own, so the
saturation at depth 0 and 63 applies between the actions of one block too. Only trace blocks
have embedded calls. A block pushes at most three addresses, because a line has at most three
records.

The return address of embedded call record i is field i of ``tc_xret``, taken from the trace
descriptor, so P1 forms no address. A partial hit delivers only the records of its prefix, so
it applies only the prefix's actions. A ``RET`` or ``CORET`` exit after an embedded call pops
the block's own last push, and P1 takes that push as the exit's target instead of the stack top.

The checkpoint of ``lfe_ras`` is taken with every block start into the FTQ entry. The stack is
changed by one of these per cycle.

* **Advance.** The block moving from P0 to P1 applies the micro-BTB summary to the current
  state. P0 knows the depth after the block and the top exactly, and the addresses of pushes
  that are not left on top are written by P1 in the block's first P1 cycle.
* **Override.** The P1 block's checkpoint is restored and its full actions are applied.
* **Repair.** The named entry's checkpoint is restored and the block's actions up to the
  redirect point are applied again (`Repair and commit`_).

P0 never waits for the return stack. The unit keeps the top and the slot below it for the
current state, so that an advance or an override applies its actions without a search, and P1
supplies the pushes that P0 did not know for as long as they are not yet in the buffer
(`lfe_ras`_).

P1 block
^^^^^^^^

P1 forms the block from the first of these that applies.

* **Trace hit.** A trace hit, unless the block's lookup was suppressed by the repair before it.
  The block takes the line's records, length and exit. A ``jalr`` exit takes its target from
  the block's last embedded push (a return to own push), else the return-stack top (returns),
  else from the ITT, else from P0's next PC, and its pair is hashed from ``tc_exit_end`` and
  that target. The pairs are those of the taken records in
  program order.
* **Micro-BTB block.** P0's window block from the micro-BTB stands as P0 predicted it when
  the BTB has no transfer for the block, or when the entry carries the repaired mark and the
  BTB contradicts it (below). Such an entry holds an exit learned from a repair that the BTB
  has not trained on yet.
* **BTB window.** The BTB's transfers that end after A's offset, in end order. The k-th
  conditional takes TAGE slot k. The block ends at the first transfer that is unconditional or
  predicted taken, or at the third conditional. Direct targets come from the BTB, and a target
  that the BTB cannot reach from its stored low bits is P0's next PC. ``JALR`` and ``ICALL``
  take the ITT's target when it hits, returns the stack top. The records are the block's
  transfers up to the exit.
* **Sequential.** Otherwise the block runs to the window end. It ends at ``end_hoff = 17``
  (next ``W + 34``) when a recorded conditional of the block straddles, so that no record lies
  past the block end, and when P0 predicted a not-taken end of 17, because predecode teaches
  the micro-BTB a straddling last instruction that the BTB does not record. The kind stays
  ``NONE`` in both cases.

Every exit address is a register of P1, a BTB target formed from stored low bits, or the window
base or the window after it (registered from P0), so P1 adds nothing.

For an entry with end E and kind K, the BTB contradicts it with a transfer after A's offset
that is one of these:

* an unconditional transfer that ends before E,
* a transfer at E of another kind, except a conditional when K is ``NONE``,
* a direct transfer at E of kind K whose reachable target is not P0's next PC, when P0
  predicts the exit taken,
* a transfer at 16 when E is 17, or at 17 when E is 16 and K is ``NONE`` or ``COND``.

It also contradicts an exit that P0 predicts taken and that it does not hold at E with kind K,
when it shows a transfer after E or fewer than four transfers and no third conditional before
E. P1 sees only four transfers after A, and a block that the BTB ends at its third conditional
never reaches E, so neither case shows the exit missing.
The rule reads only the structure of the window, so TAGE, the ITT and the return stack still
override the direction and target of a repaired block that the BTB holds as it stands. The
checks use registered BTB outputs and P0's registered fields, beside the exit selection. A
block kept against the BTB sets the ``KEPT`` bit of its BTB metadata, so that its commit always
trains the BTB (`lfe_btb`_). When P1 writes a block from a marked entry that the BTB does not
contradict, it clears the entry's mark. A repaired entry therefore stands until the BTB has
learned it, and an At at a straddler restarts into the straddling block at once. P1B forms
only trace blocks from their lines and reads no BTB, so this does not arise there.

P1 forms the block's summary as the micro-BTB stores it and overrides when any of these differ
from P0's prediction:

* the next PC, the pair count or the pairs,
* the exit kind,
* the exit's push address, when the exit is a taken ``CALL``, ``ICALL`` or ``CORET``,
* ``PCNT`` or ``PTOP``.

A block whose summary matches its actions leaves the same depth and top, so the addresses of
embedded pushes below the top never cause an override. The exception is an embedded push at
depth 63, which does not move the top, so P0 would leave a top it does not know. P1 therefore
also overrides a block with embedded pushes whose pushes before a pop reach depth 63 (its
start depth plus ``PCNT``, plus one for a ``CALL`` or ``ICALL`` exit, is 64 or more).

P1 writes all of the block's push addresses into its buffer entry in its first cycle, whether it
overrides or not. The override is taken in the block's first P1 cycle, and the block is written
to the FTQ in that cycle or later.

Repair and commit
^^^^^^^^^^^^^^^^^

A repair sets ``pc_reg`` to ``rep_target``, empties P1, restores the history and the return
stack and trains the micro-BTB, all in the repair cycle. With ``rep_tc_suppress`` the next block
ignores its trace hit.

The return stack is restored to the named entry's checkpoint, and the actions of the corrected
entry (``rep_blk``) are applied again, so the stack is exact at every slot. The FTQ cuts the
entry's records at the redirect slot, so these are the block's actions up to the redirect
point. The actions of an entry in its FTQ form are:

* a push for every valid ``CALL`` record before its last micro-op (trace entries only),
* then, when ``KIND`` is not ``NONE`` and ``TAKEN`` is set, the action of ``KIND``,
* or, when ``KIND`` is ``NONE``, the action of a valid record at the last micro-op (the entry's
  last slot in a trace entry, ``END`` in a window entry).

The last rule covers an At just behind an embedded call, where the FTQ rewrites the exit as
``NONE`` although the call executed. It relies on the
records of a window entry naming only decoded transfers, which the FTQ ensures at a decode
redirect (`lfe_ftq`_), because a record that the bytes no longer hold would apply the action of
an instruction that was never executed. An After at a transfer is applied as a Branch of the
same instruction, so its exit keeps the transfer's kind and the rule for ``NONE`` does not apply
to it. The action of a Branch or After (``rep_ras_op``) pushes ``rep_ras_addr``, its end address,
and is taken once, because the exit record at that instruction is read only for an exit of kind
``NONE``. Every other push takes its
address from the named block's own buffer entry in push order, which the restore leaves
intact, so the FTQ stores no return addresses. A repair that names no entry, and a name
mismatch or At at slot 0 (which leave no records and no exit), apply nothing.

===================  ======================================================================
Repair               Actions applied after the restore
===================  ======================================================================
Branch at s          the embedded pushes before s, then the action of the resolved kind
After at s           the embedded pushes before s, then the action of the resolved kind
At at s              the embedded pushes before s, including one at slot s - 1
decode redirect      the action of predecode's kind (window entries have no embedded calls)
decode At            none
name mismatch        none
naming no entry      none, after restoring the checkpoint of the oldest uncommitted entry,
                     or of the block in P1 when the FTQ holds none, or the current state
                     when neither exists
===================  ======================================================================

Each committed entry trains the units in the cycle of ``trn_valid``, and each unit registers
what it takes on entry.

* TAGE gets the start, the fold snapshot, the metadata and the conditional slots in program
  order. A recorded conditional counts unless it sits at the exit while the exit is no longer a
  conditional. At the exit it resolves as the exit, elsewhere as recorded. An unrecorded
  conditional exit takes the next slot, predicted not taken. Records are positions in halfwords
  for a window block and micro-op slots for a trace block, so the count follows the block's own
  path in both.
* The BTB gets the whole entry and picks its own requests.
* The ITT gets the start, the fold snapshot, the next PC and its metadata for a taken ``JALR``
  or ``ICALL`` exit. It also gets a taken ``RET`` or ``CORET`` exit whose ITT lookup hit in P1, or
  whose exit record carries a history pair other than ``hist_hash(END[3:0], NEXT[4:1])``, which
  means that the return's target was mispredicted. A wrong target that hashes to the same pair
  is not seen.
* The return stack takes the committed entry's actions by the rules above. When the entry
  pushes, the unit frees the oldest buffer entry, which belongs to the committed block, and
  writes the entry's pushes into the commit stack in push order, one cycle after ``trn_valid``.

The bound checker asserts that blocks written between repairs follow each other in start and
history pointer, that window ends lie in the window and records are in program order, that a
lookup without priority goes only when every unit is ready, that an override is followed by a
bubble, and that the micro-BTB never hits twice.

The bound checker also asserts that the first window block written after a repair that trains
the micro-BTB and restarts at the trained start never brings back what the BTB contradicts in
the trained block. It ends before the trained end only at a conditional, it has the trained
kind at that end (a conditional and no exit may stand for each other there), it runs past it
only when the trained exit can fall through, it never trades an end at 16 for one at 17 or
back, and a trained ``JAL`` or ``CALL`` keeps its target.

The return stack's restore-and-act cycle is short by construction. The slot below the top is
kept in a register and the slot below that is searched one cycle ahead, an override takes its
start state from registers, a repair's third search goes only into that register, each value
passes a single select after the block's actions are worked out on their sources, and a commit
reaches neither the top nor a restore. The search into ``hold_reg`` starts from the registered
range masks of the buffer, not from ``alloc_ptr_reg``, and the block's P1 start state loads in
every cycle, so the late advance drives only the state select. The paths from the BTB's P1
record into ``top_reg`` and ``below_reg`` are still the longest of the design (72 levels), and
``make synth`` meets 2.5 ns on them only when it builds for speed.

lfe_tage
~~~~~~~~

TAGE predicts the conditional branches of the block at A with a bimodal base and six tagged
tables T1 to T6, which see the newest 8, 16, 32, 64, 128 and 256 bits of the taken-path history
(``LFE_TAGE_HLEN_0`` to ``_5``). ``lfe_npc`` keeps the folded histories and hands them over
as ``lk_fold`` and ``trn_fold``. One read of every table gives the predictions of all three
slots, where slot k is the k-th conditional branch of the block, because an entry holds one
counter per slot. Every table is split into two banks by start bit ``A[5]``, so sequential
windows alternate between banks and a training write can usually take the bank that the lookup
leaves free.

========================  =====  ================================================================
Port                      Dir    Meaning
========================  =====  ================================================================
``lk_valid``              in     A is loaded into ``pc_reg`` at the end of this cycle (cycle N)
``lk_prio``               in     first lookup after a repair, forces ``lk_ready`` high
``lk_pc``, ``lk_fold``    in     A and its folded histories, combinational in cycle N
``lk_ready``              out    low when a training write takes the bank of ``lk_pc``
``adv``                   in     A moves from P0 to P1 at the end of this cycle
``p1_pred``               out    predicted direction per slot, stable while A is in P1
``p1_meta``               out    training metadata of A (layout below)
``trn_valid``             in     one committed block, in order
``trn_pc``,               in     block start and its fold snapshot
``trn_fold``
``trn_cond_valid``        in     slot held a conditional branch
``trn_cond_taken``        in     resolved direction per slot
``trn_cond_pred``         in     direction predicted in P1 per slot
``trn_meta``              in     ``p1_meta`` of the block
``trn_drop_event``        out    an update was dropped because the queue was full
========================  =====  ================================================================

The parameter ``AGE_PERIOD_W`` (15) sets the aging period. Everything else is fixed.

Tables
^^^^^^

==========  ===============  ===========================================  ==========================
Table       Rows             Entry                                        Macros
==========  ===============  ===========================================  ==========================
base        2 x 1,024        three 2-bit counters in bits [5:0] of an     2 per bank, 2 deep
                             8-bit word, bits [7:6] unused
T1 to T6    2 x 512 each     three 3-bit counters in bits [8:0] (slot 0   2 per bank, 2 wide
                             lowest), 7-bit tag in bits [15:9]
useful      2 x 512 each     one bit per tagged row                       none (flops)
==========  ===============  ===========================================  ==========================

The arrays are 28 ``fakeram_512x8`` macros behind ``lfe_ram_1rw``. The useful bits are
6,144 flops, so that aging can clear all of them in one cycle. They are read in P0 with the
registered rows, in parallel with the tag compare.

The row and tag of a block start A come from XOR folds, in which bit i of an input lands on bit
(i mod w) of a w-bit result.

* Bank: ``A[5]``.
* Address bits: R = ``{A[22:6], A[4:1]}`` for rows and G = ``{A[27:6], A[4:1]}`` for tags,
  with ``A[4:1]`` in the low bits.
* Base row: R folded to 10 bits.
* Row of Tt: R folded to 9 bits, XOR the index fold of table t folded to 9 bits.
* Tag of Tt: G folded to 7 bits, XOR tag fold A folded to 7 bits, XOR tag fold B folded to 7
  bits with bit i landing on bit ((i + 1) mod 7).

Prediction
^^^^^^^^^^

In cycle N the rows and tags of A are formed from ``lk_pc`` and ``lk_fold``, the bank of A is
read, and the tags are registered. In P0 every tagged entry whose tag equals A's tag hits. The
highest hitting table is the provider and the next lower hitting table is the alternate. Without
a hit the base provides, and when only one table hits the base is its alternate. A tagged
counter predicts taken at 4 to 7 and a base counter at 2 and 3. A slot follows the alternate
when the provider is tagged, its useful bit is 0 and its counter for that slot is 3 or 4 (a
fresh entry that has not proved itself yet). Otherwise it follows the provider.

The result is registered into ``p1_pred`` and ``p1_meta`` at the edge where ``adv`` is high. It
is also kept at the end of the first P0 cycle, and a later ``adv`` takes that copy, because a
training write may reuse A's bank while P0 stalls and the macro's read data is then lost.

===========  ====================================================================
Meta bits    Field
===========  ====================================================================
[2:0]        provider, 0 for the base and t for Tt
[11:3]       provider counters, three bits per slot from slot 0 (base counters in
             the low two bits)
[12]         provider useful bit
[15:13]      alternate direction per slot
[21:16]      useful bit read from each of T1 to T6, T1 lowest
===========  ====================================================================

``LFE_TAGE_META_W`` is 22.

Training
^^^^^^^^

Training never reads the tables. The committed block is registered on entry, because the
training inputs come late from the FTQ's read-out. In the next cycle its writes are formed from
the metadata and the waiting writes, queued, and written when the bank is free.

Slot k of a block is trained with the k-th conditional branch of the block's own path, counted
from the start A in program order. For a window block these are the branches in address order
up to the exit. For a trace block they are the conditional micro-ops of the delivered line or
prefix in line order, across embedded jumps and calls, and the line's last conditional is the
slot after the embedded ones. This is the order in which P1 reads the slots: the BTB's
conditional rank for a window block, and the embedded branch k and the exit slot of the trace
selection for a trace block. The rules, for slots with ``trn_cond_valid`` set, are as follows.

* The provider's counter of each slot moves one step toward the resolved direction, saturating
  at 0 and 7 (tagged) or 0 and 3 (base). A not-taken update of a counter at 0 leaves it at 0,
  and a taken update at the top leaves it there. Slots without a branch keep their counter.
* In the slots where the provider's direction differs from the alternate's, the provider's
  useful bit is cleared if the provider was wrong in any of them, and otherwise set.
* A block with a mispredicted slot (``trn_cond_pred`` not equal to ``trn_cond_taken``) whose
  provider is not T6 allocates one entry. The candidates are the tables above the provider
  whose useful bit in the metadata is 0. The lowest is taken, or the second lowest when there
  are two and bit 0 of the allocation register is 1. The new entry gets A's tag, useful bit 0,
  and counters of 4 (taken) or 3 (not taken) toward the resolved direction of each slot, or
  toward the provider's direction for a slot without a branch.
* When there is no candidate, the useful bits of A's rows in every table above the provider
  are cleared.

The allocation register is a 16-bit Galois LFSR (x^16 + x^14 + x^13 + x^11 + 1), 1 after
reset, that steps on every ``trn_valid``. An update that changes no counter, useful bit or
entry is not queued.

Newest counters
^^^^^^^^^^^^^^^

The metadata holds the counters that the lookup read, and writes of the same entry may still
wait in the queue at commit. The provider's step therefore starts from the newest write of the
provider's entry that is still queued, including the head that is written in this cycle, and
from the metadata only when there is none.

* A tagged provider's entry is the row of its table in the block's bank. A provider write or an
  allocation both count.
* The base entry is the base row in the block's bank.
* The older block of the same cycle counts as newer than every queued write, so the younger
  block steps from the older one's result.
* When the newest waiting write of the provider's row holds another tag, an allocation has
  replaced the entry, and the block writes neither the provider's counters nor its useful bit.

The useful bit, the alternate and the allocation still use the metadata. Writes that have
already left the queue are not searched, so a block whose lookup came before such a write still
steps from older counters. The search compares the provider's row with the eight queue slots
and the older block, on the path from the request register to the queue, and it has not been
timed.

Write queue and lookup priority
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The queue holds eight updates. An update that needs a write is dropped when the queue holds eight
at the start of the cycle after its ``trn_valid``, and ``trn_drop_event`` is high in that cycle.
The oldest update writes every array it touches, in its bank, in one cycle.

* It writes in any cycle in which the lookup does not read its bank (``lk_valid`` low, or
  ``lk_pc[5]`` names the other bank).
* When it has waited in the previous cycle, ``lk_prio`` is low and ``lk_pc[5]`` names its
  bank, it takes the bank, ``lk_ready`` is low and the lookup waits.

So ``lk_ready`` depends only on the queue state, ``lk_pc[5]`` and ``lk_prio``. A write that
takes the bank always completes, and the next update has not waited yet in the following cycle,
so ``lk_ready`` is never low in two cycles running. It is also never low with ``lk_prio`` and
never low without a pending write. The BPU is therefore held off for at most one cycle in every
two, and only while updates keep meeting lookups of their bank.

All useful bits are cleared at once in the cycle after every 2^15-th committed block that holds
a conditional branch.

Reset, timing and simulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Reset empties the queue and clears the registered request, the arbitration state, the aging
counter, the allocation register and the useful bits, so every useful bit reads 0 after reset. The
arrays are not reset and nothing relies on their content, so predictions may be anything until the
rows are written. The simulation model of the macro starts with random content, so that four-state
runs see no unknown predictions. ``trn_drop_event`` is never high during reset. ``lk_ready`` is
high and an update is accepted in the first cycle after reset.

Synthesis of the unit alone at the slow corner (RVT cells, 2.5 ns clock) and static timing of
its netlist without wires gave these paths. With its own estimate of wires, synthesis put the
worst path (the useful-bit read in P0) at 1.96 ns.

=====================================================================  =====  ==========
Path                                                                   Cycle  Delay (ns)
=====================================================================  =====  ==========
``lk_pc``, ``lk_fold``, ``lk_valid`` to the macro pins, with setup     N      0.74
``lk_pc`` to ``lk_ready``                                              N      0.09
macro clock to the P1 registers                                        P0     0.96
registered rows through the useful bits to the P1 registers            P0     1.28
``trn_*`` to the queue                                                 any    1.28
=====================================================================  =====  ==========

The last path was timed before the request register was added, and it now starts at that register.
Cycle N therefore leaves ``lfe_npc`` about 1.75 ns to settle ``lk_valid``, and ``lk_pc`` must
settle about 0.15 ns earlier than that, because ``lk_valid`` depends on ``lk_ready``.

lfe_ftq
~~~~~~~

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``s_redirect_*``           in     top-level redirect port, registered here
``s_commit_valid``,        in     top-level commit port
``s_commit_ftq_idx``
``bpu_wr_valid/ready``,    in     P1 write (ready is low when full or while repairing)
``bpu_wr_blk``
``bpu_wr_fall``            in     the block's exit fall-through, kept for commit
``bpu_wr_take``            in     fetch takes the block being written (trace bypass)
``fetch_valid``            out    an unfetched entry exists
``fetch_ready``            in     F0 takes it
``fetch_idx``,             out    the oldest unfetched entry
``fetch_blk``
``pf_valid``, ``pf_idx``,  out    prefetch pointer read port
``pf_blk``
``pf_ready``               in     the prefetcher takes the entry
``dec_rdr_*``              in     decode redirect from predecode (valid, idx, slot, at, pc,
                                  target, end_hoff, taken, kind)
``trc_rdr_valid/idx``      in     trace name-mismatch redirect from fetch
``tc_chg_vec``             in     trace lines killed, cleared or rewritten in this cycle
``rep_*``                  out    repair, see ``lfe_npc``
``rep_idx``,               out    the named entry, slot and whether the slot is squashed, for the
``rep_slot``, ``rep_at``          fill unit
``trn_valid/blk``,         out    committed entry, one per cycle, for training
``trn_fall``
=========================  =====  ===============================================================

A redirect names an entry by index. Truncation sets the BPU pointer to the entry after it (or to
the entry itself for *At* at slot 0, which removes the entry), and the fetch and prefetch
pointers to no further than the BPU pointer. The named entry is rewritten with the corrected exit
and history pairs. A redirect that names no entry empties the FTQ. Commit advances the commit
pointer first, so a redirect may name the entry committing in the same cycle. A back-end
redirect wins over a decode redirect, and both win over a trace name mismatch in the same cycle.

The named entry is rewritten as follows. ``E`` is the instruction's end in halfwords from its
window base (``pc[4:1]`` plus 1 or 2), and ``P`` its start (``pc[4:1]``). For a window entry the
window is the entry's, because the instruction starts inside it.

============  ==============  =============  ========  ==================  ==================
Redirect      ``END``         ``TAKEN``      kind      ``NEXT``            trains micro-BTB
============  ==============  =============  ========  ==================  ==================
Branch        ``E``           resolved       resolved  target              yes
After         ``E``           resolved       resolved  target              no
At            ``P``           0              NONE      instruction's PC    no
decode        predecode's     predecode's    its       predecode's target  yes
decode At     ``P``           0              NONE      instruction's PC    yes, as end 17,
                                                                           not taken, next
                                                                           ``W + 34``
============  ==============  =============  ========  ==================  ==================

``rep_train`` follows this table for trace entries too, and ``lfe_npc`` trains window entries
only. Records after the redirect point are dropped: in a window entry those that end after the
new ``END``, in a trace entry those at or after the new ``TLEN``, which is the slot plus one
(Branch, After) or the slot (At). The kept record of the redirecting instruction keeps its
predicted direction. ``HBITS`` and ``HCNT`` become the pairs the repair appends: in a trace
entry the kept taken records before the slot, in program order, then in both kinds the
resolved pair of a Branch or After that is kept taken (``rep_hist_cnt``, ``rep_hist_bits``).
An After at a non-transfer has kind ``NONE`` and is not taken, so it appends no pair. The entry's
fall-through becomes the instruction's end address, ``pc`` plus 2 or 4, or for a decode redirect
the window base plus ``2 * end_hoff``.

A decode redirect also drops the records of a window entry that the decoded bytes contradict.
It keeps a conditional, and a record at the new ``END`` whose kind is predecode's kind (a
decode At keeps only conditionals). A record of another kind is a transfer that the predictor
expected but predecode did not find, for example a return that self-modifying code or a page
switch replaced. Kept, it would give its return-stack action to any repair or commit that ends
the entry at it, although the instruction was never executed.

A Branch (back-end or decode) or back-end After that ends the entry at a call, return or
co-routine leaves a record of that kind at the new exit (``END`` in a window entry, the slot in
a trace entry), so that the records hold every call, return and co-routine that the entry
executed. A later redirect at that instruction gives the kind again (Branch, After) or cuts the
record with the exit (At), so the return stack never takes the action from this record. A
record of that kind already there keeps its predicted fields. Otherwise
the BPU did not predict the transfer (a ``jal`` call that only predecode found, or a ``jalr``
that only the back end resolved), and the first record that is free or sits at the exit becomes
one of that kind, marked not taken with zero history bits. Training then still sees the
transfer as unpredicted, and the ITT takes only a record marked taken as the prediction of a
return. A kept entry has at most two records before its exit, so a free record always exists.

A Branch (back-end or decode) or back-end After of a call or return kind also drives its
action on ``rep_ras_op`` with that end address as the push address. The return stack takes every
other action of the rewritten entry from ``rep_blk`` (`Repair and commit`_). The snapshot fields of the named entry
(``HPTR``, ``FOLD``, ``RAS``) go out with ``rep_blk`` and ``rep_snap_valid``. A redirect that
names no entry sends the snapshot of the oldest uncommitted entry, when one is left, which is
the state after every entry committed before the repair cycle.

Removal (At at slot 0) is decided by the slot. If the entry commits in the same cycle it is not
removed and stays as an empty committed block. A commit is ignored when the entry was never
fetched, and a checker flags it. The training read-out (``trn_valid``, ``trn_blk``, ``trn_fall``)
comes one cycle after the edge at which the commit is sampled, and shows the corrected exit when
a redirect naming that entry was sampled at the same edge. When the prefetch pointer names the
entry that fetch takes, it moves on with the fetch pointer, whatever ``pf_ready`` is. The
undefined redirect kind 3 is treated as Branch.

**Trace name mismatch.** ``trc_rdr_valid`` names a fetched trace entry whose line no longer
matches. It is applied as an At at slot 0: the entry is removed, nothing is trained, the
history and return stack are restored to its start, ``rep_target`` is its start and
``rep_tc_suppress`` is set, so the block that restarts there does not use a trace hit.

**Marks.** When ``tc_chg_vec`` names the line ``{TSET, TWAY}`` of an unfetched trace entry, or of
the entry written in that cycle, the entry's ``TMARK`` is set, and fetch then takes the name
mismatch whatever the line holds.

**Bypass.** ``bpu_wr_take`` with an accepted write moves the fetch pointer past the written entry
in the same cycle. It is allowed only when no unfetched entry exists, so the written entry is the
one fetch would take next, and the checker asserts it.

**Fetch read.** The fetch port reads the entries through a one-hot copy of the fetch index
(``fetch_sel_reg``, 48 flops, reset to entry 0), because F0 continues from this read through the
ITLB to the I-cache macro address. The copy follows every update of the fetch pointer, and a
fetch move only rotates it. The checker asserts that it always equals the decoded index.

**Storage.** The entries are flops (``entry_reg``, 48 x 418 = 20,064 bits, beside the
fall-through array of 48 x 63 bits), although ``entry_reg`` is over the layout flow's
4,096-bit memory limit. We keep them in flops because of their read ports:

* fetch, prefetch, commit and repair read entries in the same cycle, and a redirect rewrites
  the named entry while P1 writes a new one;
* repair needs the named entry's snapshot and transfer records in the cycle after the redirect
  is sampled;
* the trace marks compare ``tc_chg_vec`` with the ``TSET`` and ``TWAY`` of every entry in every
  cycle.

The training metadata (``META``, 24 bits of an entry) is the only field that commit alone reads.
Moving it into 1R1W register-file macros would still leave over 18,000 bits of ``entry_reg`` in
flops, so the memory limit (``SYNTH_MEMORY_MAX_BITS``) is raised to 32,768 bits in synthesis
and in the layout config instead. No other array of the design is over 4,096 bits in flops.

lfe_fseq
~~~~~~~~

==================================  ======  ===============================================================
Port                                Dir     Meaning
==================================  ======  ===============================================================
``fetch_*``                         in/out  FTQ fetch port
``be_flush``, ``rep_valid``         in      flushes
``tlb_lk_valid``, ``tlb_lk_va``     out     ITLB lookup in F0
``tlb_lk_hit``, ``tlb_lk_fault``,   in      combinational result: hit with PA, or fault with code;
``tlb_lk_exc``, ``tlb_lk_pa``               neither means a walk is pending, retry
``ic_req_valid/ready``,             out/in  F0 window request (``pa[47:5]``)
``ic_req_pa``
``ic_resp_*``                       in      F1 result (valid, hit, err, fwd, data, set, way)
``ic_resp_cancel``                  out     the I-cache's F1 lookup is not held in F1 (cancelled in F0)
``kill_valid/set/way``              in      I-cache kill broadcast, marks matching bundles unfit
``fb_*``                            out     head bundle of the fetch buffer (see below)
``fb_pop``                          in      predecode consumed the head bundle
``bpu_wr_valid/ready/blk``          in      P1 write to the FTQ, for the trace bypass
``bpu_wr_take``                     out     fetch takes the block that P1 writes in this cycle
``fence_clear``,                    in      fence.i or sfence.vma accepted, chicken bit
``tc_disable``
``tc_clear``                        out     trace clear: fence, or a rise of ``tc_disable``
``f3_valid``, ``uopq_free``         in      F3 holds a group, free queue entries
``tc_rd_valid/set/way``,            out     trace data read, with the entry's name and mark
``tc_rd_name/mark``
``tc_rd_ok``,                       in      result of the read, one cycle later
``tc_rd_uops``
``trace_pd_valid/lane``             out     trace group in the ``LFE_PDI_*`` layout, to its own decoder
``trc_rdr_valid/idx``               out     name-mismatch redirect to the FTQ, registered
``fl_gap``                          out     a trace block went to the queue since the last decoded group
``block_event``,                    out     an FTQ entry was taken, a trace group was written into the
``tc_hit_event``,                           queue, and that group is a partial hit
``tc_partial_event``
==================================  ======  ===============================================================

A bundle carries ``ftq_idx``, the block fields (``start_pc``, ``end_hoff``, ``taken``,
``kind``, ``next_pc``), ``win_va`` (the window base of this request), ``cont`` (this is the
continuation request), ``last`` (no continuation follows), ``exc`` (fault on this window),
``data`` (32 bytes), and the trace-source sideband ``src_valid`` (bytes came from an installed
line, not forwarded from a fill), ``src_set``, ``src_way``, ``unfit``.

F0 takes the FTQ entry with its first window. The continuation of a straddling block, and
every retry after a miss, take the block fields from the copy held for F1, so that the FTQ counts
the entry as fetched as soon as any of its micro-ops can be delivered. An ITLB miss holds F0 and
retries every cycle. An I-cache miss in F1 cancels the request in F0
and re-issues the missed request from F0 until it hits or reports an error. The I-cache therefore
sees repeated and cancelled lookups, and ``ic_resp_cancel`` marks the cancelled ones in F1, so
that they allocate no fill buffer ahead of the block that fetch retries. A cancelled lookup can
still take the one error answer of a failed fill, and then the real request misses, fetches
again and gets the error itself. This costs time and never correctness. A faulting first
window makes a bundle with ``exc`` set and no data, after which F0 issues nothing until the next
flush. An error on a continuation window marks only the continuation.

A trace block at the FTQ head is never given to F0. It is delivered as described in `Trace
delivery`_.

lfe_itlb
~~~~~~~~

==============================  ======  ============================================================
Port                            Dir     Meaning
==============================  ======  ============================================================
``lk_*``                        in/out  lookup, see fseq
``s_redirect_valid``            in      context is sampled from ``s_ctx_*`` on a redirect
``s_ctx_priv``,                 in      context port
``s_ctx_satp``
``ctx_priv``                    out     current fetch privilege (for ARPROT)
``ctx``                         out     context register ``{mode, priv, asid}``
``lk_miss_event``               out     a fetch lookup got neither a translation nor a fault
``pf_lk_valid``,                in      second lookup port, for the prefetcher
``pf_lk_va``
``pf_lk_hit``,                  out     translation usable by fetch as it is, combinational
``pf_lk_pa``
``s_sfence_*``                  in/out  sfence.vma port
``m_ptw_req_*``,                out/in  walker port, one walk outstanding
``s_ptw_resp_*``
``miss_event``                  out     a walk was issued
==============================  ======  ============================================================

lfe_icache
~~~~~~~~~~

==============================  ======  ============================================================
Port                            Dir     Meaning
==============================  ======  ============================================================
``req_valid/ready/pa``          in/out  F0 window read; ready is low in an install cycle and in reset
``resp_valid``                  out     F1 result of the request accepted in the previous cycle
``resp_hit``                    out     data valid (from the arrays, or forwarded when ``resp_fwd``)
``resp_err``                    out     the line's fill ended in SLVERR or DECERR
``resp_fwd``                    out     data came from a fill buffer (never a trace source)
``resp_data``                   out     32 bytes
``resp_set``, ``resp_way``      out     source location of a hit from the arrays
``resp_cancel``                 in      fetch cancelled the request answered in this cycle
``kill_valid/set/way``          out     an install replaced a valid line, or an invalidation hit
``s_fencei_*``,                 in/out  fence.i, L2 invalidate, AXI4 read master
``s_inval_*``, ``m_axi_*``
``priv``                        in      for ARPROT
``rep_valid``                   in      FTQ repair, drops the prefetch block held
``trace_hold``                  in      the trace line selected after a restart waits for its read
                                        (``sel_hold`` of the trace cache), installs wait
``pf_valid/ready``,             in/out  FTQ prefetch port
``pf_idx``, ``pf_blk``
``fetch_take``,                 in      fetch takes the FTQ entry ``fetch_idx`` in this cycle
``fetch_idx``
``pf_tlb_valid/va``,            out/in  second ITLB lookup, combinational
``pf_tlb_hit/pa``
``miss_event``                  out     a fill buffer was allocated for a demand miss, in the cycle of
                                        the miss response
``access_event``                out     a request was accepted
``pf_issue_event``              out     AR handshake of a prefetch fill
``demand_issue_event``          out     AR handshake of a demand fill
``pf_useful_event``             out     first hit on a line brought by a prefetch fill
==============================  ======  ============================================================

Replacement uses a 3-bit tree per set. The victim, chosen when the buffer is allocated, is an
invalid way, else the tree's choice, else any way, where a way that a live fill of the same set
has already claimed is never taken and the lowest index wins among equals. A miss allocates a
fill buffer if none holds the line and one is free, and reports a miss. The requester retries. A
retry of a line whose critical half has arrived is a forwarded hit. A demand fill that ended in
error answers the next lookup of its line with ``resp_err`` and is then freed (a flush also
frees it). A miss allocates nothing when fetch has cancelled the request (``resp_cancel``) or in
a flush or repair cycle, because fetch no longer waits for that block. Fetch then retries an
older block, and a buffer freed in that cycle must go to it. The back-end redirect also frees
every buffer whose read is still waiting for the AR register, demand and prefetch alike, and no
waiting read is loaded in that cycle. A read already valid on AR must stay there until accepted,
so it completes and installs as usual.

An install writes the array through the port that F0 reads, and it comes first, so
``req_ready`` is low in an install cycle. Every restart of fetch (a back-end redirect, a decode
redirect or a trace name-mismatch repair) is applied as a repair (``rep_valid``), which follows
a back-end redirect (``be_flush``) by one cycle. Two holds keep installs away from the first
block of a restart.

* **Request hold.** A window block that starts the restart and hits in the ITLB sends its
  first request in the third cycle after the repair. Installs therefore wait in the third and
  fourth cycles after the last flush or repair, until F0 takes a request, and an unrelated
  install never refuses that first request.
* **Trace hold.** An install kills the trace lines built from the line it replaces. The trace
  cache's write hold (`Writes`_) is high from the cycle after the repair's lookup up to the
  read of the line selected for the first block, and it reaches the I-cache as
  ``trace_hold``. Installs
  wait while it is high, so that the first block of a trace-hit restart is read intact.

Both holds give way in a repair cycle. F0 has nothing of the new path to send then, and a kill
in the cycle of the repair's lookup clears the line's valid bit before the P0 compare reads
it, so the lookup leaves that line out. The repair starts new holds, but a completed fill
goes ahead in every repair cycle that no invalidation probe takes.

* While completed fills wait, installs therefore never stop for more than nine cycles in a
  row: a probe cycle that takes a repair cycle, then the eight cycles of the trace hold after it.
  A trace lookup that misses holds installs only in its P0 and first P1 cycles, but the
  suppressed lookup of a name-mismatch repair can select a line that is never read, and then
  holds them for all eight. The invalidations that a waiting install blocks wait as long.
* A block whose own fill waits to install is not delayed, because its lookups are forwarded
  from the buffer.
* Later requests of the restart (a continuation, a retry after a miss) may meet an install.

Prefetch
^^^^^^^^

The prefetcher (``rtl/lfe_pfetch.v``) walks the FTQ from its prefetch pointer, which the FTQ
keeps at or ahead of the fetch pointer. It holds one block in a take register and at most one
line to probe. It takes the entry on ``pf_valid`` whenever it holds no line or decides its line
in that cycle, and the block in the take register moves on in that cycle. A window block is
looked up in the ITLB's second port from the take register, in the cycles after it is taken, and
the line of its first window is probed in the second tag copy in the cycle it moves on. The half of that window is the fill's critical half. A
continuation line is not prefetched, because the block that follows a straddling block usually
starts in it and is prefetched itself.

The block is dropped, with nothing allocated, when:

* it is a trace block;
* the second ITLB port has no hit for it (a miss, a permission or range fault, or a held walker
  fault), because prefetch never starts a walk;
* fetch takes the same entry (``fetch_take`` with its index), in the cycle it is taken or any
  later cycle before it allocates;
* ``be_flush`` or ``rep_valid`` is high;
* the probe hits, or any busy buffer holds the line, stale ones included.

``pf_ready`` is low in reset, in flush and repair cycles, and while a block is held without a
decision. The FTQ drags the prefetch pointer along with the fetch pointer, so fetch is never
held up by a waiting block.

**Probe.** The second tag copy has one port, which an install takes first and an accepted
invalidation second. The prefetch probe gets the port in the remaining cycles. The decision is
made in the cycle after a probe, from the tags read in that probe, the valid bits of that cycle
and the buffers of that cycle. A block that cannot decide (no probe, too few free buffers, or a
demand allocation in the same cycle) probes again in every cycle it waits. We never decide on
older tags, because the line may have been filled and installed in the meantime and would then
be read a second time.

**Allocation.** The block allocates a buffer when the probe missed, no busy buffer holds the
line, at least two buffers are idle and F1 does not allocate in the same cycle, so a demand miss
always finds a buffer and takes the one allocation of the cycle. The victim way is chosen by the
demand rules from the block's set. From then on the buffer is an ordinary fill: it issues its
AR through the same register, forwards halves to a demand lookup that joins it, installs, and
becomes stale on fence.i or an invalidation of its line. A redirect frees it only while its
read waits for the AR register.

**Errors.** A prefetch fill that ends in error is freed one cycle after its last beat. It is
never installed and never answers ``resp_err``, and it is not taken as a reclaimable error
buffer. A demand lookup that joined it misses again after the release and allocates its own
fill, which gets the error itself.

**Events.** ``access_event`` is every accepted request. ``pf_issue_event`` is the AR handshake
of a buffer allocated by the prefetcher, taken from a bit that travels with the AR register, and
``demand_issue_event`` is the handshake of any other buffer. ``IC_MISSES`` counts the latter,
because a demand fill dropped at a redirect never reads.
For ``pf_useful_event`` every buffer has an unused bit, set at a prefetch allocation and
cleared by the first forwarded hit, and every cache location has a mark bit (1,024 flops,
reset), written with the buffer's unused bit at install and cleared by an array hit. The event
is a forwarded hit from an unused buffer or an array hit on a marked location, so each prefetch
fill counts at most once. A forwarded hit in the install cycle installs the line unmarked.

**Kill broadcast.** The kill must leave the cache early in its cycle, because the trace cache
compares it with every source record and the FTQ marks its trace entries from that compare in
the same cycle. So the kill starts at flops and never reads the valid-bit array through a set
mux:

* The install candidates (live, complete and error-free buffers) are registered from the
  buffers' next state, and the lowest candidate installs.
* Each fill buffer keeps the valid bit of the way it claimed. The bit is taken at allocation
  and cleared by fence.i or by a probe hit on that way, and the install's kill uses it. No
  other install can set it meanwhile, because the way stays claimed while the buffer is live.
* An accepted invalidation registers the valid bits of its set from the next state of that
  cycle, which are the bits of the probe cycle, and the probe compares its tags under them.
* ``kill_set`` and ``kill_way`` are the probe's location in a probe cycle and the first
  candidate's otherwise. They have meaning only with ``kill_valid``.

``lfe_icache_chk`` asserts that the install kill and the probed valid bits equal the array
whenever they are used.

**Timing.** The take cycle runs from the prefetch pointer through the FTQ read mux to the take
register. The lookup cycle runs from the take register through the second ITLB compare to the
tag macro address, a shorter path than F0's. The decision cycle runs
from the tag macro through the compare and the buffer checks to the buffer and AR registers, as
F1's miss path does, plus the gate on F1's own allocation. The decision also reaches
``pf_ready`` and the FTQ's prefetch pointer in that cycle, as F1's hit reaches ``fetch_ready``.
In ``make synth`` all three cycles meet 2.5 ns, and the worst path through the second ITLB
port, from the take register to the held line's address, has 218 ps to spare.

**Checks.** ``lfe_icache_chk`` asserts that no two live buffers hold one line, that a cancelled
or squashed lookup allocates nothing, that a request in the third or fourth cycle after a flush
or repair with none accepted since is accepted outside a repair cycle, that no install happens
while ``trace_hold`` is high outside a repair cycle, that installs never stop for more than nine
cycles in a row while a completed fill waits, that a prefetch allocation leaves a buffer idle, names no line a busy buffer holds,
and never meets a flush, a repair or a demand allocation, that ``resp_err`` always names a
failed demand fill, and that ``pf_issue_event`` is exactly the AR handshake of a prefetch
buffer. ``lfe_itlb_chk`` asserts that the two ITLB ports agree on a page they look up together.

lfe_predecode
~~~~~~~~~~~~~

==================================  ======  ===============================================================
Port                                Dir     Meaning
==================================  ======  ===============================================================
``fb_*``, ``fb_pop``                in/out  head bundle
``uopq_free``                       in      free queue entries; a group is emitted only when at least 16
``pd_valid``                        out     registered lane valid mask, packed from lane 0
``pd_lane``                         out     eight ``LFE_PDI_W`` lanes
``pd_src_*``, ``pd_unfit``          out     trace-source sideband of the group
``dec_rdr_*``                       out     registered decode redirect
``be_flush``, ``rep_valid``         in      flushes
``kill_valid/set/way``              in      marks held bytes unfit
``tc_clear``                        in      marks the carry, the group emitted and the group in F3 unfit
==================================  ======  ===============================================================

The decode-redirect fields other than ``dec_rdr_valid`` load with every bundle rather than on
the redirect itself, because the redirect decision comes late from the target compare. They
hold meaning only in the cycle in which ``dec_rdr_valid`` is high, and the FTQ reads them only
then.

lfe_decode
~~~~~~~~~~

Combinational: ``pd_valid``, ``pd_lane`` in, ``uop_valid``, ``uop_lane`` (eight ``LFE_UOP_W``
lanes) out. The predecoded fields pass through unchanged.

lfe_uopq
~~~~~~~~

``in_valid`` (packed from lane 0) and ``in_uop`` from decode; ``trace_valid`` and
``trace_uop`` from the two trace decoders (up to sixteen lanes); ``free_count``; ``be_flush``;
``m_uop_valid``, ``m_uop_ready`` and the eight output lanes. The output lanes are registers.
The queue holds 48 micro-ops (`Micro-op queue`_ under `Two-ahead prediction`_).

The two inputs are never valid in the same cycle (the checker asserts it), so the queue takes
whichever group is present through one input mux per lane, selected by that lane's bit of
``in_valid``. The bit comes from a register, and a lane with neither valid bit is not written. Like a decoded group, a trace group goes
straight into the output register when the queue is empty or its output is taken.

lfe_regs
~~~~~~~~

The register port, ``hart_id``, ``tc_disable`` out, and one event input per counter. The
events come from these places:

=====================  ========================================================================
Counter                Event
=====================  ========================================================================
``BLOCKS``             ``lfe_fseq`` takes an FTQ entry for F0, for a trace read, or by bypass
``TC_HITS``            a trace group is written into the queue, ``TC_PARTIAL`` when the
                       entry's ``TPARTIAL`` is set
``P1_OVERRIDES``       ``override_event`` of ``lfe_npc``
``IC_ACCESSES``        ``access_event`` of ``lfe_icache``, a request of F0 accepted
``ITLB_LK_MISSES``     ``lk_miss_event`` of ``lfe_itlb``, a fetch lookup without translation or
                       fault
``TC_FILLS``,          ``fill_event`` and ``kill_event`` of ``lfe_tcache``
``TC_KILLS``
``TC_DROPS``           ``drop_event`` of ``lfe_tfill``
``UOPQ_EMPTY``,        ``m_uop_valid[0]`` low, and high with ``m_uop_ready`` low
``RENAME_STALLS``
``PF_ISSUED``,         ``pf_issue_event`` and ``pf_useful_event`` of ``lfe_icache``
``PF_USEFUL``
=====================  ========================================================================

Several events come from ports (``m_uop_ready``, ``m_axi_arready``, ``m_ptw_req_ready``) or
from late unit logic, so every event is registered before it counts. A counter is a 32-bit low
half, a 32-bit high half and a flag that marks the upper 28 bits of the low half all ones. The
low half adds the registered event (up to 8 for ``UOPS``) to its low four bits, and the high
half increments when that add carries out while the flag is set, so no carry chain is longer
than 32 bits and the two halves always agree. The value a read takes is the counter plus its
registered event, which is the counter's next state, so software sees the counts as if the
events were added in their own cycle. ``lfe_regs_chk`` keeps a plain 64-bit sum of every event
and asserts that each counter's read value equals it in every cycle.

lfe_btb
~~~~~~~

The main BTB has 4,096 entries in 1,024 sets of four ways. An entry describes one 32-byte
window and holds up to four transfers, which is enough for three conditional branches and a
taken exit after any start in the window. A window with more transfers than that keeps its
first four in one way (the lower way) and the rest in a second way of the same set under the
same tag (the upper way), so a window holds up to eight transfers. The set index is
``VA[14:5]``, so consecutive windows alternate between the two banks (bank ``VA[5]``). The tag is ``VA[29:15] ^ VA[44:30]``.
A partial tag can alias, which costs time and never correctness, because predecode and the
back end check every prediction.

============  =====  ==========================================================================
Field         Bits   Meaning
============  =====  ==========================================================================
``kind``      3      ``LFE_XFER_*`` kind, ``NONE`` marks an empty slot
``end``       5      instruction end in halfwords from the window base, 1 to 17 (17 straddles)
``sel``       2      target region: 0 the window's, 1 the next, 2 the previous, 3 out of reach
``low``       18     target ``VA[18:1]``
============  =====  ==========================================================================

A way is ``{recent, tag, four transfers}`` (128 bits) and a set row is four ways (512 bits).
Each bank is a 512 x 512 array on four ``fakeram7_256x256`` macros, eight macros in all. The
transfers of a way are packed from slot 0 in rising ``end`` order, and no two share an end.
At most two valid ways of a set share a tag. When two do, the lower way holds four transfers
and every transfer of the upper way ends after the last one of the lower way.

**Targets.** A region is 512 KB (``VA[63:19]``). A conditional branch reaches 4 KB and ``jal``
reaches 1 MB, so every direct target within 512 KB of its window lies in the window's region
or a neighbouring one. A longer ``jal`` may be out of reach (``sel = 3``), and then its
``p1_xfer_target_ok`` is low. Region arithmetic wraps at the top of the address space, as the
PC does. P0 computes the region plus and minus one and the next window base from the
registered block start, so P1 forms every target and fall-through address with multiplexers
only.

============================  =====  ============================================================
Port                          Dir    Meaning
============================  =====  ============================================================
``lk_valid``, ``lk_prio``,    in     lookup of block start A in the cycle in which next-PC select
``lk_pc``                            forms it; the array is read at the edge that starts P0
``lk_ready``                  out    low when training takes the bank of ``lk_pc``
``adv``, ``flush``,           in     A moves to P1, repair cycle, P1 override squashes P0
``p1_kill``
``p1_hit``                    out    the window's tag matched, even when no transfer follows A
``p1_xfer_valid[k]``          out    transfer k ends after A's offset (``end > A[4:1]``)
``p1_xfer_end/kind[k]``       out    its end and kind
``p1_xfer_target[k]``         out    its target, valid with ``p1_xfer_target_ok[k]``
``p1_xfer_fall[k]``           out    the address after it, window base plus ``2 * end``
``p1_seq``                    out    window base plus 32
``p1_meta``                   out    ``|p1_xfer_valid``, the ``SEEN`` bit of the block's BTB
                                     metadata
``trn_valid``, ``trn_blk``    in     committed FTQ block
``trn_drop_event``            out    a training request found the queue full
============================  =====  ============================================================

P1 gives the transfers at or after A in end order, packed from slot 0, and the caller takes
them in slot order. The outputs hold while A is in P1 and change only at ``adv``.

**Lookup.** The row is read for all four ways at the edge that starts P0, and the tags are
compared in P0. Of two matching ways, the lower way is the one whose slot-0 transfer ends
lower. The compare of the slot-0 ends runs beside the tag compare. P0 lines up the eight
transfers of the lower way and then the upper way, drops those that end at or before A's offset
and registers the first four of the rest for P1. Four are
enough, because a block ends at its third conditional or its first unconditional transfer. P1
selects among these four registered transfers as before, with no search and no adder.

**Training.** The committed block is registered on entry, because ``trn_blk`` comes late from the
FTQ's read-out, so a request reaches the queue one cycle after ``trn_valid``. A committed block
becomes a request unless one of these holds:

* It is a trace block, whose records hold slots and not window positions.
* Its end does not lie after its start, or lies past 17.
* It has no exit transfer and P1 saw no BTB transfer for it.
* P1 took its transfers from the BTB and it committed with the exit that P1 gave it.

The block's BTB metadata has two bits. ``SEEN`` is ``p1_meta``, which means that P1 saw at least
one transfer at or after A (``|p1_xfer_valid``). ``KEPT`` means that P1 kept a repaired
micro-BTB block against those transfers (`P1 block`_), so it took them when ``SEEN`` is set and
``KEPT`` is clear. The exit is the one P1 gave when the valid record whose position equals
``END`` has the committed kind and direction and, for a taken exit, the history pair
``hist_hash(END[3:0], NEXT[4:1])`` of the committed next PC. When no record lies at ``END`` the
exit must be ``NONE``. A repair that changes the exit's position, kind or direction fails this
test, except a decode redirect that drops the stale exit record and leaves ``NONE``, and so does
a changed target unless its pair happens to be equal. A block that passes would leave its row
unchanged apart from the recent bit, so we do not train it. The cost is that a correctly
predicted hit does not refresh its way's recent bit. The blocks that pass with a stale row are
trained on their next commit while the repair's micro-BTB entry lasts, because that entry is
then kept against the BTB.

The queue holds eight requests, and a request that finds it full is dropped with
``trn_drop_event`` (one cycle after its ``trn_valid``). Training is a three-step pipeline. The
queue head reads its set, the new row is computed in the next cycle (mod), and a changed row
waits in a two-row write buffer until its bank is free. A read can issue in every cycle, and a
read and a write can go to the two banks in one cycle. A read waits while an update of the same
set is in mod or in the write buffer, so updates of one set apply in commit order, and while the
buffer could not take its row. The oldest row of the write buffer always sits at its head
pointer. The rules for the new row are:

#. A way matches when the set was written since reset, the way holds a transfer and its tag
   is equal. The window's transfers are those of its lower way followed by those of its upper
   way, up to eight in end order.
#. In the block's span (ends after the start offset, up to and including the block end), the
   stored transfers that are not conditional, and the one at the block end, are removed. A
   committed block holds only not-taken conditionals before its exit, so the others are stale.
   Transfers outside the span stay. A block without an exit (kind ``NONE``) keeps a conditional
   stored at its end, because nothing in the block shows it stale. A not-taken branch that ends
   exactly at the window end is such a conditional, and it would otherwise be removed on every
   commit and missed when it is next taken. A block that ends at 17 also removes a transfer that
   ends at 16, and one that ends at 16 a transfer that ends at 17, because only one of the two
   can be an instruction end.
#. A taken exit is stored at the block end with its kind and target. A not-taken exit is kept
   only when a conditional was stored at that end, and it keeps that target.
#. When eight transfers stay and the exit is added, the stored one with the highest end leaves.
#. The first four transfers in end order are written to the lower way and the rest to the
   upper way. An upper way that is left without a transfer is written empty, which frees it.
#. Without a matching way only a taken exit allocates, and the new way holds the exit alone.
   The victim is the lowest empty way, else the lowest way whose recent bit is clear.
#. A window whose transfers no longer fit its lower way and that has no upper way takes one
   (a spill). Its victim is chosen as above after the lower way's recent bit is set, so the
   lower way is never the victim.
#. The lower way and a written upper way have their recent bits set. When all four would be
   set, only those stay set.
#. The other ways of a set not written since reset are written empty.

**Bank sharing.** Lookups, training reads and training writes meet in ``lfe_bank_arb`` (see
`lfe_bank_arb`_), which the ITT shares.

**Reset.** The arrays are never cleared. A 1,024-bit register of sets written since reset is
cleared instead, so the BTB is empty after reset and no array content is read before it is
written. The queue and the training pipeline are reset. A set's bit is set one cycle after its
row write, to keep the bank grant off the 1,024 enables. No lookup sees the gap, because a
lookup of the set reaches P0 two cycles after the write at the earliest. A training read takes
its set's bit in the read cycle and carries it into mod in a register, so the 1,024-bit select
stays off the row update. A read one cycle after the write of its set would miss the bit, so
the bit of that write is forwarded to it.

lfe_itt
~~~~~~~

The indirect target table has 512 entries in two banks of 64 sets of four ways. It predicts the
target of ``jalr`` exits that are not returns (``JALR``, ``ICALL``). It also learns returns whose
target the return stack got wrong, such as a ``jr t0`` dispatch that the hint rules make a
return, but P1 takes every return's target from the return stack. It is keyed on the block start
A, because a block has at most one indirect exit, and on the path history through the folds of
TAGE table 2 (32 history bits). With ``fi``, ``fa`` and ``fb`` that table's index fold and tag
folds A and B, R = ``{A[21:6], A[4:1]}`` and H = ``{fa, fb, 0}``:

* bank ``A[5]`` (the BTB's bank bit, so ``lk_ready`` depends on ``lk_pc`` alone)
* set ``R[5:0] ^ R[11:6] ^ R[17:12] ^ R[19:18] ^ fi[5:0] ^ fi[9:6]`` (6 bits)
* tag ``A[35:22] ^ A[39:36] ^ H[13:0] ^ H[17:14] ^ {A[12:6], A[4:1]}`` (14 bits)

The set takes the start's offset, so that blocks starting at different points of one window
(window and trace blocks ending at the same jump) usually fall in different sets. Up to four
contexts that share a set each keep a way, and the tags tell them apart.

Lookup and training form the set and tag with the same functions, from ``lk_pc`` and ``lk_fold``
in the lookup cycle and from ``trn_pc`` and ``trn_fold`` (the FTQ's snapshot of the same folds at
the block start) at commit. An entry is ``{confidence (2), tag (14), target VA[48:1]}`` (64
bits), and way w of a set row takes bits [64w+63:64w]. Each bank is one ``fakeram7_64x256``
macro, one set per word. The target is sign-extended from ``VA[48]``, which gives back every
Sv39 and Sv48 address and every bare address below 2^48. Valid bits and recent bits are 512
flops each, one per entry, cleared at reset. A valid bit is set one cycle after its entry is
written, as in ``lfe_btb``.

The ports follow ``lfe_btb`` for the lookup, with ``lk_fold`` added. P0 compares the tags of
the four ways of the set read, and ``p1_hit`` is a valid way whose tag matches and whose
confidence is 1 to 3, ``p1_target`` its target, and ``p1_meta`` equals ``p1_hit``
(``LFE_ITT_META_W`` is 1). A new entry therefore predicts only after its target has been seen a
second time. ``trn_pc`` is the block start, not the ``jalr``'s own PC, ``trn_fold`` the block's
fold snapshot and ``trn_target`` its committed next PC. The table cannot see the exit kind, so
``lfe_npc`` raises ``trn_valid`` only for a block that it should learn.

After training on a committed block with start A, fold snapshot F and target T, one way of the
set of (A, F) is updated. It is the way whose tag matches, if any. Otherwise it is the victim,
which is the lowest empty way, else the lowest way with confidence 0, else the lowest way whose
recent bit is clear. The update is as follows.

============================================  ================================================
Way at training                               Update
============================================  ================================================
tag match, same target                        confidence up by one, saturating at 3
tag match, other target, confidence 1 to 3    confidence down by one
tag match, other target, confidence 0         target replaced, confidence 0
no match, P1 hit (``trn_meta`` is 1)          none, the entry was replaced since the lookup
no match, victim valid, confidence 1 to 3     victim's confidence down by one
no match, victim empty or confidence 0        victim filled with the new tag and target,
                                              confidence 0
============================================  ================================================

The matching or filled way has its recent bit set, and when all four would be set, the other three
are cleared. Training never fills a way while another way of the set holds the same tag, so at
most one way hits, and the checker asserts this. A block that commits the same target twice under
the same history hits with that target from the next lookup after the second update is written,
unless a fifth context of the set evicts it in between.

The committed block is registered on entry, because the training inputs come late from the
FTQ's read-out, and it reaches a four-request queue one cycle after ``trn_valid``. A request
that finds the queue full is dropped, and the internal pulse ``trn_drop_event`` is high in that
cycle for the bound checker. Unlike the drops of the BTB and TAGE, it is not in the cycle
accounting. The training pipeline is that of ``lfe_btb``, with a set row of four ways, and the
banks are shared through ``lfe_bank_arb``.

lfe_bank_arb
~~~~~~~~~~~~

``lfe_btb`` and ``lfe_itt`` each hold one instance, which shares the two banks of the table
between the lookup and the training pipeline's read and write. Bank b is used in a cycle by at
most one of these:

* the lookup, when ``lk_valid`` is high and ``lk_bank`` is b,
* the training write, when ``wr_grant`` is high and ``wr_bank`` is b,
* the training read, when ``rd_grant`` is high and ``rd_bank`` is b.

The lookup always goes first. A write is granted when it wants a bank that the lookup leaves
free, and a read when it also does not meet a wanted write of its bank, so a write goes before
a read of the same bank. A P0 that stalls (P0 valid and none of ``adv``, ``flush`` or
``p1_kill``) keeps its bank, because the macro holds its read data only until the next access.
``p0_bank`` is the bank read for the block in P0.

When a training access has waited one cycle, ``lk_ready`` goes low for lookups in its bank
unless ``lk_prio`` is high, but never in two cycles running, so training refuses lookups at most
one cycle in two. ``lk_ready`` depends only on the arbitration state, ``lk_bank`` and
``lk_prio``.

The checker ``lfe_bank_arb_chk`` serves both instances. It asserts one access per bank and
cycle, no grant without a request, the pinned bank of a stalled P0, that a lookup is issued only
with ``lk_ready`` and replaces only a P0 block that moved or was squashed, that ``lk_ready`` is
high with ``lk_prio``, low only while a training access waits and never low in two cycles
running.

lfe_ras
~~~~~~~

The return stack behaves as the 32-entry circular stack of *History and return stack* in the
interface specification. It is built from a 32-entry commit stack, written only at commit, and
a 64-entry speculative buffer in allocation order. Every block that pushes allocates the next
buffer entry when its actions are applied, and the entry records the block's pushes in order,
up to three, each with its address (``VA[63:1]``) and its slot (the depth before the push, mod
32). A block without a push allocates nothing, so an entry that the FTQ removes (At at slot 0)
never holds one. Pointers carry a generation bit. The live entries run from the commit pointer
to the allocation pointer, and each committed block that pushed frees the oldest one.

Slot k of the speculative stack holds the youngest push to slot k in the live entries, and the
commit stack's slot k when there is none. A freed entry resolves to the commit stack, which
holds the same address. Beside the two pointers we keep their range masks in registers (entries
below the allocation index, entries at or above the commit index), stepped with the pointers,
so the search of every cycle starts from flops. It finds the highest match below the
allocation index and the highest match overall at once, and takes the first when there is one. The top (slot ``(depth - 1) mod 32``) and the slot below it are held in
registers, so an advance or an override never searches the buffer in the cycle that uses the
result. The unit searches in these cases only, each from registers.

* In every cycle it searches the current state for the slot two below the top and registers the
  result. A pop in that cycle takes its new top from the register below the top, and the
  registered search result becomes the new slot below in the next cycle. In the first P1 cycle
  of a block whose summary hid some of its pushes, P1's value of that slot replaces the search,
  because the block's entry is written only at the end of that cycle.
* An advance saves the top and the slot below for the block's override in P1. The override can
  come only in the block's first P1 cycle, where the registered search is that of its start
  state, so it needs no search of its own.
* A repair searches the restored checkpoint for the top and the two slots below it, then reads
  the named block's own buffer entry for the pushes it applies again.

The buffer keeps no link from an entry to the one below it, because a chain deeper than 32
overwrites slots that older links would still name. With the search by slot the rule holds
exactly:

* After 40 calls and 33 returns the depth is 7 and the top is slot 6, which holds the 39th
  call's address (the 7th call wrote it first).
* A push at depth 63 writes slot 31 and leaves depth 63 and the top at slot 30.
* A pop at depth 0 leaves depth 0 and a zero top.

=============================  =====  ===========================================================
Port                           Dir    Meaning
=============================  =====  ===========================================================
``top_addr``, ``top_depth``    out    speculative top and depth, from registers
``ckpt``                       out    ``{allocation pointer (7), depth (6)}`` (``LFE_RAS_CKPT_W``
                                      is 13)
``adv_valid``                  in     the block in P0 advances and applies its summary
``adv_pcnt``, ``adv_ptop``,    in     the summary (``PCNT``, ``PTOP``), the exit's action and its
``adv_op``, ``adv_addr``              push address
``p1_pcnt``, ``p1_push``,      in     the full actions of the block in P1: embedded pushes and
``p1_op``, ``p1_addr``,               their addresses, the exit's action and push address, and
``p1_ptop``                           the block's ``PTOP`` as P1 forms it
``p1_differs``                 out    in the block's first P1 cycle, its full actions leave
                                      another depth or top than its summary did
``ovr_valid``                  in     override: restore the P1 block's start and apply its full
                                      actions
``rep_valid``, ``rep_ckpt``    in     repair: restore a checkpoint; entries past its pointer are
                                      freed
``rep_pcnt``, ``rep_op``,      in     the number of the named block's own pushes applied again,
``rep_addr_own``,                     then the exit's action, and its push address (the block's
``rep_addr``                          next own push when ``rep_addr_own`` is set)
``commit_valid``               in     a committed block pushed (from ``trn_valid`` and
                                      ``trn_blk``), in block order
=============================  =====  ===========================================================

Fewer than 52 blocks can hold a buffer entry at any time: 48 FTQ entries, the block in P1, and up
to two committed blocks whose commit has not reached the commit stack (one cycle in the FTQ's
training read-out and one in the unit). The buffer therefore never overwrites a live entry, and
the checker asserts it. Should the buffer fill all the same, as it can in a unit testbench that
never commits, its oldest entry moves to the commit stack as if committed, so that the youngest
pushes survive. Every committed block was applied speculatively with the same actions,
so its entry holds exactly the pushes that the commit stack takes. The commit is registered for
one cycle so that it reads an entry that a repair rewrote in the same cycle. Address bit 0 is
not stored and reads as zero. The control registers are reset, and the address arrays are not,
because a slot is read only after a push wrote it.

lfe_tcache
~~~~~~~~~~

The trace cache holds 512 lines of up to eight micro-ops in 64 sets of 8 ways. The BPU looks it
up through a tag/descriptor array (cycle N to P1), fetch reads the micro-ops of a trace block
from a data array, and the fill unit writes whole lines. Valid bits, source records and
replacement state are flops. The unit is split into ``rtl/lfe_tcache.v`` (line state, kills,
replacement and disagreement state), ``rtl/lfe_tcache_probe.v`` (one lookup on its own copy of
the tag array, used twice), ``rtl/lfe_tcache_lookup.v`` (P0 compare and the candidates held to
P1), ``rtl/lfe_tcache_select.v`` (P1 selection), ``rtl/lfe_tcache_write.v`` (the writer) and
``rtl/lfe_tcache_read.v`` (a fetch read port on its own copy of the data array, used twice). The
descriptor, candidate and data-word layouts are in ``rtl/lfe_tcache_desc.vh``.

================================  =====  =========================================================
Port                              Dir    Meaning
================================  =====  =========================================================
``ctx``                           in     context register of the ITLB, ``{mode, priv, asid}``
``tc_disable``                    in     chicken bit (level), a rise clears every line
``fence_clear``                   in     fence.i or sfence.vma accepted this cycle
``lk_valid``, ``lk_pc``           in     lookup of block start A in cycle N
``lk_prio``                       in     first lookup after a repair, only with ``lk_valid``
``lk_ready``                      out    high outside reset, lookups are never refused
``adv``                           in     A moves from P0 to P1 at the end of this cycle
``p1_pred``                       in     TAGE's directions for A, slot k for branch k
``p1_*``                          out    selected line and block for A, as npc's ``tc_*`` list
``p1_xret``                       out    return address of each delivered call record, field i
                                         for record i (``VA[63:0]``), zero for other records
``rd_valid``, ``rd_set``,         in     data-array read in cycle R
``rd_way``, ``rd_name``,
``rd_mark``
``rd_ok``, ``rd_uops``            out    result in R+1
``wr_valid``, ``wr_line``         in     fill line in the ``LFE_TFL_*`` layout
``wr_ready``                      out    the line is taken at this edge
``wr_abort``                      out    the line taken earlier was cancelled in this cycle
``kill_valid/set/way``            in     I-cache kill broadcast
``chg_vec``                       out    lines killed, cleared or rewritten (one bit per
                                         ``{set, way}``)
``sel_hold``                      out    the write hold after a prioritised lookup, for the
                                         I-cache's installs
``fill_event``                    out    a line became valid
``kill_event``                    out    a kill cleared at least one valid line
================================  =====  =========================================================

Arrays and naming
^^^^^^^^^^^^^^^^^

A line is named by its start ``VA[63:1]``, its path (``LFE_TC_PATH_W``) and its context. The
set is ``VA[6:1] ^ VA[12:7]`` and the tag is ``VA[63:7]``. Both arrays sit behind
``lfe_ram_1rw``. The tag/descriptor array is split into eight RAMs, one per way, each word
holding the 384-bit descriptor padded with zeros to 512 bits. A lookup reads all eight, and a
tag write takes only the RAM of its way.

=================  =============================  =============================================
Array              Organization                   Macros
=================  =============================  =============================================
tag/descriptor     8 ways x 64 sets x 512 bits    16 x ``fakeram7_64x256``, 2 per way
data               512 lines x 1,024 bits         8 x ``fakeram7_256x256``, address ``{set, way}``
=================  =============================  =============================================

Beside the arrays, every line keeps in flops a 10-bit fold of its tag and context (the XOR of
the ten 10-bit pieces of ``{ctx, tag}``, zero-extended to 100 bits) and its path, written with
its tag. The writer chooses the way from these and never reads the array.

The data word holds the eight stored micro-ops (``LFE_TCU_W`` each, slot 0 lowest) in bits
[767:0] and the copy of the name ``{path, start[63:1]}`` in bits [834:768]. The remaining bits
are written as zero.

The descriptor is built by the writer from the fill line. The exit record is the record whose
slot is ``len - 1``. Every other record is embedded, and branch k is the k-th embedded
conditional record (there are ``path[3:2]`` of them).

===========  ================================================================================
Bits         Field
===========  ================================================================================
[56:0]       tag ``VA[63:7]``
[78:57]      context
[82:79]      path
[86:83]      length, 1 to 8
[116:87]     three records of 10 bits from record 0: valid, slot (3), kind (3), taken, hbits (2)
[120:117]    ``end`` of the exit record, zero without one
[183:121]    ``fall`` of the exit record, or the line's ``next`` without one (``VA[63:1]``)
[246:184]    ``target`` of the exit record, zero without one
[309:247]    ALT0, the other direction of branch 0 (its ``target`` when stored not taken,
             else its ``fall``), or the return address of an embedded call in record 1
             after a call in record 0
[372:310]    ALT1, the other direction of branch 1, or the return address of an embedded
             call in record 0, or in record 1 after another kind in record 0
[374:373]    index of the exit record, 3 for none
[375]        branch 0 is record 1 (record 0 is an embedded ``jal`` or call)
[379:376]    length through branch 0 (its slot plus 1)
[383:380]    length through branch 1
===========  ================================================================================

Every address of a block's exit is stored whole, so P1 forms ``p1_exit_next`` and
``p1_exit_fall`` with multiplexers only. The same holds for ``p1_xret``. A call that is the
exit record returns to ``fall``. An embedded call is never one of the line's branches, and
the fields it reuses are the ones that no branch of such a line needs, because the line then
has at most one embedded branch. The fill line's ``fall`` of the record is stored there.

Lookup
^^^^^^

In cycle N ``lk_valid`` reads the set of ``lk_pc``, and the tag and ``ctx`` are registered. In
P0 a way matches when its valid bit is set, its tag and context equal A's and ``tc_disable`` is
low. The valid bits are read in P0, so a line cleared up to the end of cycle N never matches. The
writer keeps at most two lines with one start and context in a set (the checker asserts it). The
lowest matching way becomes candidate 0 and the highest candidate 1. A candidate is dropped when
its line is killed, cleared or has its tag rewritten in any cycle from P0 up to and including
the ``adv`` cycle, because A's FTQ entry does not exist yet to be marked.

**Second path.** Every line has a disagreement count of 2 bits. In the cycle after a block's
first P1 cycle, a partial hit raises the count of the selected line (up to 3) and a full hit
clears the counts of both candidates. A start whose other line is selected as a partial hit
only at some lookups, for example at a loop exit, therefore never reaches 3. When a line
whose count is 3 matches a lookup without ``lk_prio`` in its first P0 cycle, that lookup
starts a miss run, and the count of every such matching line is cleared.
The block of that lookup and the lookups after it miss, whatever their start, until three
blocks that missed for the run have moved to P1. A lookup replaced in P0 is not counted,
because its block never reaches fetch. A tag write clears the count of its way. The first
lookup after a repair never misses for a run, because its block must meet the trace-hit
limit on the first micro-op, and it ends the run.

The blocks of a run are fetched through the I-cache, so the fill unit sees three blocks of
the predicted path in a row and builds it, and the writer keeps both paths of the start
(below). Missing at the start alone is not enough. The typical case is a loop whose body is
one block. Its start holds the exit path and a line closed at the loop branch because the
next block hit (``fl_gap``), and both deliver the same prefix. Leaving out one line selects
the other, and a single miss builds the short line again. Three blocks in a row give the
line through the back edge and the line that starts behind it. So a start whose selections
disagreed with the predictions three times in a row gets the predicted path built, and that
path then hits in full.

The candidates are kept in registers from the first P0 cycle on, because the writer may use
the tag port while A waits in P0 and the array output is then lost. ``adv`` loads them into the
P1 registers, so ``p1_*`` change only at an ``adv`` edge and with ``p1_pred``.

**Selection.** A line diverges at the first branch k whose stored direction (``path[k]``)
differs from ``p1_pred[k]``, and agrees through k branches then. A line that does not diverge is
a full hit and agrees through ``path[3:2]`` branches. Of two candidates the one with more
agreement wins, then the one that delivers more micro-ops, then the lower way. A full hit gives
the whole line and a divergence at branch k a partial hit that ends at that branch. The exit
branch of a full hit is the ``path[3:2]``-th conditional branch of the block, so it takes
``p1_pred[path[3:2]]``.

====================  ===========================================  ==============================
Output                Full hit                                     Partial hit at branch k
====================  ===========================================  ==============================
``p1_len``            line length                                  slot of branch k plus 1
``p1_path``           the line's path                              the line's path
``p1_xrec``           every record (``pos`` = slot, stored         the records up to branch k,
                      ``taken`` and ``hbits``), a conditional      branch k taken as
                      exit taken as ``p1_pred[path[3:2]]``         ``p1_pred[k]``
``p1_exit_kind``      kind of the exit record, ``NONE`` without    ``COND``
``p1_exit_taken``     the exit's prediction for a conditional      ``p1_pred[k]``
                      exit, 1 for other kinds, 0 without
``p1_exit_next``      ``target`` when taken, else ``fall``         ``target`` of branch k when
                      (``next`` without an exit record)            taken, else its ``fall``
``p1_exit_fall``      ``fall`` of the exit (``next`` without)      0
``p1_exit_end``       ``end`` of the exit, 0 without               0
``p1_xret``           ``fall`` of every call record                ``fall`` of the call records
                                                                   up to branch k
====================  ===========================================  ==============================

``p1_set`` is A's set and ``p1_way`` the winner's way. Without ``p1_hit`` the other outputs
carry no meaning, and ``p1_partial`` is low. For a ``jalr`` kind ``p1_exit_next`` is the target
recorded by the fill unit, which npc replaces with the RAS or ITT target.

**Changes in P1.** A candidate whose line is killed, cleared or rewritten while A is in P1
stays in ``chg_vec`` in every cycle from the next one until the following ``adv`` edge. The FTQ
therefore marks A's entry in the cycle it is written, however long P1 waits. The extra bits
can only mark entries that name the old content of that line.

Writes
^^^^^^

``wr_ready`` is high outside reset when no write is in progress, and always while
``tc_disable`` is set. The writer takes the line at that edge and the fill unit forgets it. A
line taken while ``tc_disable`` is set, in a ``fence_clear`` cycle, in a cycle where
``tc_disable`` rises, or in a cycle whose kill names one of its sources is dropped without
``wr_abort``. A taken line then goes through these steps, one cycle each at best.

#. **Tag write.** The way is chosen from the valid bits, the folds, the paths, the younger
   bits and the tree of the set, and the descriptor is written to that way's RAM. The step
   waits while a write hold (below) is in force and in a cycle with ``lk_prio`` high. The
   writer reads ``lk_prio`` without ``lk_valid``, which comes late out of P1's override, so
   that no change vector waits for it. The written way's valid bit is cleared and its bit is
   set in ``chg_vec``. When a valid way of the set has the line's fold and path, the line is
   dropped in this step instead, without ``wr_abort``. A rewrite would clear a line in use and
   mark every FTQ entry that names it, for a line that can differ only in length.
#. **Data.** The data word is written in the first cycle without ``rd_valid``. The valid bit is
   set and the sources are recorded when ``kill_valid``, ``fence_clear`` and a rise of
   ``tc_disable`` are all low in that cycle. A write in a kill cycle sets no valid bit and is
   repeated in the next free cycle, unless the kill names one of the line's sources.

**Writes beside lookups.** A tag write and a lookup may take place in the same cycle. The
lookup then reads the seven other ways, and its P0 compare leaves the written way out, whatever
set the write names. A lookup is never refused, so ``lk_ready`` is high outside reset.

The way is chosen in this order, where the same start means a valid way with the same fold.
Two starts whose folds are equal are taken as one. This changes only the victim, or drops a
line whose path equals that of a line of the other start, and keeps every rule on names and
paths.

* With two or more ways of the same start, the lowest of them that is not the younger, else
  the lowest. The younger is the one written or hit in full later, kept in one flop per line.
  A tag write sets its own flop and clears those of the other ways of the same start. A full
  hit with two candidates sets the flop of the selected line and clears the other's, in the
  cycle after its first P1 cycle, and wins over a tag write in that cycle. The line that serves
  the predicted path is then kept when the start's other path is built again, for example
  the exit path of a loop.
* The lowest invalid way.
* The tree's victim. When that way holds the one line of the same start and context, the other
  way of its pair is taken instead, so that both paths stay.

Every tree has 7 bits that point at the victim. Bit 0 picks the half (1 for ways 4 to 7), bits 1
and 2 the pair inside the lower and the upper half, and bits 3 to 6 the odd way of pairs 0 to 3.
A use sets the bits on its path to point away from the used way. A tag write uses its way in
its cycle. A hit uses the winner's way in the cycle after the first P1 cycle, to keep the
selection off the path into the 64 trees.

**Write hold after a repair.** The priority of ``lk_prio`` covers only its own lookup cycle,
and a tag write in the next cycles could rewrite the line selected for that block before fetch
reads it (the bypass read in the block's first P1 cycle). An I-cache install could kill it in
the same way. The read would then fail and fetch would restart through a name-mismatch
redirect, well past the specification's bound on the first micro-op after a redirect. We
therefore hold the writer off the tag port after every lookup with ``lk_prio``, and
``sel_hold`` gives the same hold to the I-cache, which holds its installs under it. The hold
starts in the next cycle and lasts up to and including the first of these cycles.

* The block's first P1 cycle, when it has no ``p1_hit``.
* The cycle of a read (``rd_valid``) of ``{p1_set, p1_way}`` as selected in that first P1
  cycle, from that cycle on.
* The eighth cycle after the lookup.

Another lookup with ``lk_prio`` restarts the hold. While it holds, the writer neither reads
nor writes the tag set and ``lk_ready`` stays high. Data writes, clears and cancels are not
held, nor are the kills of invalidation probes. A hold ended by the eight-cycle limit (for
example after a suppressed lookup, which is never read) leaves the selected line open to a
rewrite or a kill, and the FTQ's mark then keeps the read safe.

A kill that names one of the sources of the line in progress, ``fence_clear`` or a rise of
``tc_disable`` cancels it in any step, and ``wr_abort`` is high in that cycle. A tag write in a
cancelled cycle still happens and leaves its way invalid. The writer takes a line every three
cycles at best.

Kills, clears and fetch reads
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A kill clears, at the end of its cycle, every valid line that has a source record equal to
``(kill_set, kill_way)``. ``fence_clear`` and a rise of ``tc_disable`` clear every valid bit.
``chg_vec`` is the or of the lines cleared in this cycle, the way whose tag is written, and the
candidates held stale in P1. While ``tc_disable`` is set nothing matches and every offered line
is dropped, so the fill queue drains.

A read in cycle R addresses ``{rd_set, rd_way}`` and registers the name, ``rd_mark`` and the
line's ``chg_vec`` bit. In R+1 ``rd_ok`` is high when the line's valid bit is set in R+1, the
name copy equals ``rd_name``, ``rd_mark`` was low and the line was not in ``chg_vec`` in R.
Reading the valid bit in R+1 makes a kill, a clear or a tag write in R fail the read.
``rd_uops`` is the stored word, whatever ``rd_ok``. The registered ``chg_vec`` bit is formed
from two parts: the line's bit of the kills, clears and stale candidates, and a compare of the
read line with the line of a tag write in R. The writer's way choice settles late in R, so this
keeps it off the 512-line select.

Reset, timing and checks
^^^^^^^^^^^^^^^^^^^^^^^^

Reset clears the valid bits, the younger bits, the disagreement counts, the miss run, the
trees, the writer, the write hold and the lookup state. The source records, folds and paths
are read only behind a valid bit and are not reset. Every data write that sets a valid bit
also writes the line's source records. The arrays and the payload registers of the candidates
and of the line in progress are not reset either, because they are read only behind a valid
bit. ``lk_ready`` and ``wr_ready`` are low during reset and high in the first cycle after it.

The writer's line register loads ``wr_line`` in every cycle in which the writer is idle, and
holds it while a write is in progress. Its enable then comes from the writer's state alone, and
neither ``rst_n`` nor the ports of the handshake reach it. We chose this over a reset registered
inside the unit, because every input is sampled normally in the first cycle after reset, and one
more reset cycle inside the unit would drop a lookup or a line offered then. The two changes
take the 16,896 source-record flops off the reset net and the reset and the handshake ports off
the enable of the 1,377-bit line register, and they leave the behaviour at every port unchanged.

The writer forms the set index and the 10-bit start fold from ``wr_line`` and loads them with
the line register. The way choice then starts from flops, and the tag write and its line reach
``chg_vec`` early enough for the FTQ's marks, which select one bit of the 512 for every entry.

Synthesis of the unit alone at the slow corner (RVT cells, 2.5 ns clock, a fifth of the period
at each port) and static timing of its netlist without wires gave these paths.

=================================================================  ======  ==========
Path                                                               Cycle   Delay (ns)
=================================================================  ======  ==========
``lk_pc``, ``lk_valid`` to the tag macro pins, with setup          N       0.75
``lk_prio`` to ``lk_ready``                                        N       0.04
tag macro clock to the P1 registers                                P0      1.94
P1 registers to ``p1_*``                                           P1      1.03
``p1_pred`` to ``p1_*``                                            P1      0.92
writer registers to the younger bits                               write   2.35
kill inputs to the line state                                      any     1.13
``rd_*`` to the data macro pins, with setup                        R       0.67
data macro clock to ``rd_ok``                                      R+1     0.76
=================================================================  ======  ==========

These paths were timed before the tag array was split into one RAM per way. The way is now
chosen from flops (writer registers and the set's folds to the tag macro pins), which
replaced the path from the tag macro clock to its write data (1.83 ns). That path has not been
timed since. The miss run puts an OR of the eight way matches and one gate per way on the
path from the tag macro clock to the P1 registers, which has not been timed either.

The bound checker ``lfe_tcache_chk`` asserts the port rules above (``lk_ready`` with
``lk_prio`` and ``lk_valid``, no lookup refused outside reset, no tag write beside a
prioritised lookup, no transfer in reset, ``wr_ready`` while disabled, ``wr_abort`` only with a write in
progress, no data write beside a fetch read, no tag access during a write hold and a hold of
at most eight cycles), that no line becomes valid after a kill of one of its sources or a
clear since it was taken, the shape of every line
taken, that a valid bit falls only with its ``chg_vec`` bit and rises only by a data write, that
at most two ways match a lookup, that a lookup leaves out every matching way or none, and
none with ``lk_prio``, that a hit names A's start and context, that ``p1_*`` hold
while A waits in P1, that no two valid lines of a set share a name, that a replacement tree is
touched only in the cycle after a hit's first P1 cycle, and that every source of a valid line
and of the line in progress is valid in the I-cache (``ic_valid``, the I-cache's valid bits by
``{set, way}``).

lfe_tfill
~~~~~~~~~

The fill unit cuts the decoded I-cache stream into trace lines in the ``LFE_TFL_*`` layout and
hands them to the trace cache through a write queue. It sees every group of window-block
micro-ops that enters the micro-op queue from F3. Decode delivers the group late in the cycle,
so we register it on arrival and scan its eight lanes against the open line in the next cycle.
One lane's records are formed in ``rtl/lfe_tfill_lane.v`` and the queue is
``rtl/lfe_tfill_queue.v``. Each lane's target and fall-through address are added before the
group register, so the scan cycle, which ends in the queue push, holds no adder. The offset
leaves decode late, so the static target is summed by a parallel-prefix adder written out in
the RTL. Synthesis had built a plain ``+`` there as a ripple chain that missed the clock. The
fall-through step is written out as a prefix tree of AND gates for the same reason.

The line rules read only the transfer kinds of a group, so we also work them out before the
group register and register them with the group (the group plan):

* the transfers and conditional branches in the lanes below each lane,
* for an open line that already holds 0 to 3 transfers, the lanes that end it by its third
  transfer or a ``jalr`` kind, and whether an earlier lane does,
* for a new line starting at each lane, the lanes it scans and the lane that ends it.

The scan picks the open line's case by its transfer count and adds the length rule from its
micro-op count. Every field of a new line is formed for each possible start in parallel, and
the new line's first lane selects one. The open line's slots and records are filled from the
lanes that its counts place there, so only whether a lane is taken arrives late.

==============================  =====  ==============================================================
Port                            Dir    Meaning
==============================  =====  ==============================================================
``tc_disable``                  in     chicken bit (level), no line is built while it is set
``fence_clear``                 in     fence.i or sfence.vma accepted this cycle
``ctx``                         in     context register of the ITLB, recorded by each line
``fl_valid``, ``fl_uop``        in     group entering the micro-op queue, packed from lane 0
``fl_src_valid/set/way``        in     the group's I-cache location (valid low for forwarded data)
``fl_unfit``                    in     the group must not be used for filling
``fl_gap``                      in     an FTQ block was delivered between this group and the last
``tr_valid``, ``tr_idx``        in     a trace block entered the micro-op queue, and its FTQ index
``rep_valid``                   in     FTQ repair this cycle
``rep_none``, ``rep_idx``,      in     the repair names no entry, or the FTQ index and slot of the
``rep_slot``                           micro-op it names (``rep_at`` is not used)
``be_flush``                    in     raw back-end redirect
``kill_valid/set/way``          in     I-cache kill broadcast
``wr_valid``, ``wr_line``       out    oldest queued line
``wr_ready``                    in     the trace cache takes ``wr_line`` at this edge
``wr_abort``                    in     the trace cache cancelled the line it had taken
``drop_event``                  out    a line was dropped in this cycle
==============================  =====  ==============================================================

The queue depth is the parameter ``QUEUE_DEPTH`` (4 lines).

**Building lines.** Every conditional branch, ``jal``, call and ``jalr`` kind is a transfer
and gets a transfer record.

* A line ends after its eighth micro-op, after its third transfer and after any ``jalr`` kind
  (``JALR``, ``ICALL``, ``RET``, ``CORET``). A ``jal``, a direct call and a conditional branch
  in either direction are embedded, and the line goes on at the lane's predicted next PC (the
  target of a call). The record of an embedded call keeps its ``fall``, which the descriptor
  stores as the return address.
* A line is closed before a micro-op whose PC is not its predecessor's predicted next PC,
  before a group with ``fl_gap``, before an unfit group (``fl_unfit``, ``fl_src_valid`` low,
  or a kill of its location while it arrives or waits for the scan), before a micro-op with an
  exception (fetch fault or illegal instruction), and before a group whose location would be
  the line's fourth.
* A new line starts at lane 0 of a group with slot 0 (a window block's start), or at a
  micro-op that follows the last micro-op taken into a line. The second case is where the
  previous line ended inside a block or closed before a fourth location. After an exception,
  an unfit group, a gap or a dropped line, the next line waits for a block start.
* A group can end or close the open line and start one new line. A new line that ends inside
  its own group, or is closed before an exception lane of its own group, is queued in the next
  cycle, and the lanes after it start no line. Ending inside the group needs a group that goes
  on after its third transfer, so a block holding conditional branches that the predictors did
  not see.
* A line stays open until a group, a repair, a kill or a clear ends it.

=====================  =========================================================================
Line field             Value
=====================  =========================================================================
name                   ``{path, start VA[63:1]}``. The path is the number of embedded
                       conditional branches and their directions, the first in bit 0. A
                       conditional branch that is the last micro-op is not in the path.
ctx                    ``ctx`` in the cycle the line starts
len                    1 to 8
next                   ``VA[63:1]`` after the last micro-op, whatever its kind
transfer records       in program order from record 0, unused records zero
``slot``               position in the line
``taken``              predicted direction of a conditional branch, 1 for every other kind
``hbits``              ``hist_hash`` of ``end`` and ``target[4:1]``
``end``                ``VA[4:1]`` after the instruction
``target``             PC plus immediate for a conditional branch, ``jal`` and call, the lane's
                       predicted target for a ``jalr`` kind
``fall``               PC plus 2 or 4
sources                distinct I-cache locations from record 0, unused records zero
micro-ops              ``{rvc, instruction, VA[63:1]}`` from slot 0, unused slots zero. The
                       instruction is the expanded 32-bit one.
=====================  =========================================================================

**Repairs.** A repair of any kind drops the open line when it names a point at or before the
line's last micro-op. We wait for ``rep_idx`` and ``rep_slot`` rather than dropping the open
line on ``be_flush`` alone, because the compare is then exact in every case but one. Two facts
at the ports decide the rules. A micro-op named by the back end has transferred before the edge
at which the redirect is sampled, so it left F3 at least two cycles before ``be_flush``. A
decode or trace repair names the youngest micro-op that has reached F2 or a younger one, so it
never lies before the line's first micro-op.

* In the ``be_flush`` cycle the group in the scan entered the queue one edge earlier and is
  younger than the named micro-op, so it is dropped. No line is queued in that cycle or in the
  repair cycle that follows.
* The back-end repair keeps the open line, complete or not, when it names the FTQ entry of
  the line's last micro-op at a later slot, or an entry delivered from the trace cache after
  the line. ``rep_none`` and every other entry drop the line in the cycle after the repair.
  The fill unit does not see the commit pointer, so it takes every other entry as older than
  the line.
* The line records the FTQ index of every trace block that enters the micro-op queue after
  its last micro-op (``tr_valid``, one bit per entry, cleared when the line takes micro-ops
  or a new line starts). No group joins the line after such a block, because the next group
  arrives with ``fl_gap``. An index in this set names the newest entry of that index, which
  lies after the line, even when the FTQ has wrapped since the line's own entries.
* A decode or trace-mismatch repair is registered and compared in the next cycle with the
  open line as the scan of the repair cycle left it. The line records the FTQ entries it holds
  micro-ops of (one bit per entry). The line is dropped when the repair names no entry, or when
  the named entry is one of them, unless it is the last micro-op's entry at a later slot or a
  trace entry recorded after the line. Any other entry is younger than the line and keeps
  it. A decode repair that names the last micro-op of the open line therefore drops it, even
  though that micro-op carries the corrected exit.
* A line queued in the repair cycle of a decode or trace-mismatch repair, or one that ended
  inside its own group, is kept. Its path ends at the named micro-op at the latest, and that
  micro-op is correct.
* Queued lines are not touched by repairs. Each one is a consistent path under its own name.

**Kills, clears and contexts.**

* A kill drops the open line when it records the location, clears every queued line that
  records it, and makes a registered group from that location unfit. A line is never offered
  on ``wr_valid`` in a cycle that kills or clears it.
* ``fence_clear`` and ``tc_disable`` drop the open line, empty the queue and make the
  registered group unfit.
* A group that arrives under another ``ctx`` drops the open line. ``ctx`` changes only at a
  redirect, so this needs a repair that kept the line.
* The scan decides from registers alone, to keep the kill and repair inputs off its path. A
  line dropped in the cycle of a group therefore loses the lanes it would have taken.
* The line register loads a group's lanes without the kill, repair and context compares of
  that cycle. Those compares only decide whether the line stays valid and whether it is
  queued, and a line that is not valid is never read.

**Write queue.** The queue holds ``QUEUE_DEPTH`` lines in flops and offers the oldest. A line
stays in the slot it was pushed into, and an age matrix of ``QUEUE_DEPTH`` x ``QUEUE_DEPTH``
bits keeps the order. A line moves to the trace cache at an edge where ``wr_valid`` and
``wr_ready`` are both high. A push takes a free slot, or a slot freed at the same edge by a
write, a kill or a clear. Only when every queued line stays does a push drop the oldest one,
even while it is offered. So ``wr_valid`` can fall, or ``wr_line`` change, without
``wr_ready`` after a push into a full queue, a kill or a clear, and at no other time. A killed
line frees its slot at the edge that ends the kill cycle, without a write. At most one line is
queued per cycle. A group in F3 in cycle c is scanned in c + 1, and a line it ends is offered
from c + 2 (c + 3 for a new line that ends inside its own group or is closed before an
exception lane in it).

``drop_event`` is high in a cycle in which the open line or a queued line is dropped, or
``wr_abort`` is high, so drops in the same cycle count once. The checker asserts the shape of
every queued and offered line (length, records, path, sources, and that each micro-op starts
where its predecessor's record leads), the write handshake, the repair and clear rules, that
no line stays open across an exception lane, and that a push drops a line only when the queue
stays full.

Trace-cache and predictor rules
-------------------------------

These rules span several units. The design review and the protocol models depend on them, and
each is stated in detail in the unit section named.

* A trace line ends after its eighth micro-op, after its third transfer and after any ``jalr``
  kind. It is closed before a micro-op with a fetch fault or an illegal instruction, and before
  a group that would bring a fourth I-cache location (`lfe_tfill`_). Direct calls are
  embedded, so a trace block can hold up to three calls, each with a push, and the exit's own
  action. ``p1_xret`` gives the return address of every call the block delivers
  (`lfe_tcache`_).
* The fill unit closes the open line before any micro-op that does not follow its
  predecessor's predicted next PC. A back-end repair drops the open line unless it names a
  later slot of the FTQ entry that holds the line's last micro-op or a trace block delivered
  after the line, and a line completing in
  the cycle of the redirect is dropped with the group in the scan. A decode or name-mismatch
  repair drops the open line when it names no entry or an entry that the line holds, unless it
  names a later slot of the line's last entry (`lfe_tfill`_). Forwarded fill data and groups
  marked unfit are never trace sources.
* An I-cache kill (set, way) clears every valid trace line that records the location, drops the
  open line and every queued line that record it, and cancels the write in progress when the
  line records it. A data write in a kill cycle sets no valid bit. fence.i, every sfence.vma
  and setting ``TC_DISABLE`` clear every trace valid bit, empty the write queue, cancel the
  write in progress, drop the open line and mark F0 to F3 unfit. F0 is included because a
  block in F0 can hold the old translation when sfence.vma is accepted (`lfe_tcache`_,
  `Trace delivery`_).
* When a trace line is rewritten, killed or cleared, every unfetched FTQ entry that names it is
  marked, and a marked entry takes the name-mismatch redirect whatever name it finds
  (`lfe_ftq`_). A line changed while its block waits in P0 or P1 is dropped from the selection
  or kept in ``chg_vec`` until the block is written.
* A start whose selections were partial hits three times in a row starts a miss run of three
  blocks, so that its predicted path is built from the I-cache (`lfe_tcache`_).
* Trace lookups are never refused. A trace tag write goes ahead beside a lookup, which then
  does not see the written way (`lfe_tcache`_).
* The first prediction read after a redirect (``lk_prio``) has priority over trace-tag writes
  and training. A training write waits or is dropped, and the trace writer and I-cache
  installs are held off for up to eight cycles, until fetch has read the line selected for
  that block. This keeps the trace-hit redirect limit of 5 cycles (`Trace delivery`_). An
  invalidation's kill or a clear in the read cycle cannot be held off, and the block then
  restarts through the I-cache by a name-mismatch repair, past the I-cache-hit limit
  (*Larawag-IFU interface specification*, section Redirect bound).
* The return stack is a 32-entry commit stack and a 64-entry speculative buffer with one entry
  per block, which holds up to three pushes. Slot k of the speculative stack is the youngest
  live push to slot k, or the commit stack's slot k when there is none, so an entry freed by
  commit resolves to the commit stack (`lfe_ras`_). Fewer than 52 blocks hold an entry, so the
  buffer never fills and the redirect bound needs no condition on it.
* ``lfe_tcache_chk`` asserts that every I-cache location recorded by a valid trace line or by
  the write in progress is valid in the I-cache. The open line and the write queue are not
  checked against the I-cache's valid bits. ``lfe_tfill_chk`` asserts only that no line is
  offered in a cycle whose kill names one of its locations.

The fill, invalidation, fence.i and kill protocol, with these trace-side rules, is model-checked
as described in *Model checking of the fill and kill protocol* (``doc/model_results.rst``).
The cycle model follows the built writer, which chooses its way from flops, writes the tag
beside a lookup and waits for ``lk_prio`` and the write hold, and it found no counterexample.

RAMs
----

``lfe_ram_1rw`` has parameters ``DEPTH`` and ``WIDTH`` and ports ``ce``, ``we``, ``addr``,
``wdata``, ``rdata``. Read data appears in the cycle after the access and holds until the next
access. At or under 4,096 bits it is flops. Above that it tiles the fakeram shape named by its
``MACRO`` parameter and refuses (``$error`` at elaboration) a shape that does not tile.

==========================  ==========================================  ================================
Array                       Organization                                Macros
==========================  ==========================================  ================================
I-cache data                4 ways x 2 halves x 256 x 256               8 x ``fakeram7_256x256``
I-cache tags                2 copies x 4 ways x 256 x 34                8 x ``fakeram7_256x34``
BTB                         2 banks x 512 x 512 (a set row of 4 ways)   8 x ``fakeram7_256x256``
ITT                         2 banks x 64 x 256 (a set row of 4 ways)    2 x ``fakeram7_64x256``
TAGE base                   2 banks x 1,024 x 8                         4 x ``fakeram_512x8``
TAGE T1 to T6               6 tables x 2 banks x 512 x 16               24 x ``fakeram_512x8``
trace tag/descriptor        8 ways x 64 x 512                           16 x ``fakeram7_64x256``
trace data                  512 x 1,024                                 8 x ``fakeram7_256x256``
TAGE base, copy B           2 banks x 1,024 x 8                         4 x ``fakeram_512x8``
TAGE T1 to T6, copy B       6 tables x 2 banks x 512 x 16               24 x ``fakeram_512x8``
ITT, copy B                 2 banks x 64 x 256                          2 x ``fakeram7_64x256``
trace tag/descriptor, B     8 ways x 64 x 512                           16 x ``fakeram7_64x256``
trace data, copy B          512 x 1,024                                 8 x ``fakeram7_256x256``
==========================  ==========================================  ================================

These are 132 macros in all, 54 of them the second read copies of two-ahead prediction. Every other array is flops: the micro-BTB, the ITLB, the FTQ, the
history ring, the return stack, the fill unit's write queue, TAGE's useful bits, and the valid
bits, source records and replacement state of the caches and predictors, with the trace
lines' folds and paths. Valid bits, pointers, useful bits and replacement state are reset.
Payloads that are read only behind a valid bit or after a write (the micro-BTB entries, the
return stack's addresses, the trace candidates, source records, folds and paths) are not.

The FTQ's ``entry_reg`` (20,064 bits) is the one flop array over the flow's 4,096-bit memory
limit. It stays in flops because fetch, prefetch, commit and repair read it in the same cycle
and repair reads the named entry in the cycle after the redirect (see `lfe_ftq`_), so
synthesis and the layout config raise ``SYNTH_MEMORY_MAX_BITS`` to 32,768 bits.

Floorplan
---------

We lay out the design unit by unit, because the whole front end (about 790,000 cells and 78
macros) is far larger than one layout run can take. Every unit uses the same flow
configuration and the same unit constraints, which give the 2.5 ns clock and a fifth of the
period at every port, as at the top. A unit without macros is placed freely in a square core.

Hold on a wire between two units is met only through their port budgets, because each unit
has a clock tree of its own and no run times the two together. Every input assumes that its
data changes no earlier than 50 ps after the clock edge, so every output must keep its value
for at least that long (a minimum output delay of -50 ps), and the layout adds delay to an
output that would change sooner.

Two units are laid out in parts and one at a reduced size, each part again alone with a fifth
of the period at its ports:

==============  ===========================================================================
Unit            Laid out as
==============  ===========================================================================
``lfe_npc``     its parts ``lfe_btb``, ``lfe_tage``, ``lfe_itt``, ``lfe_ubtb``, ``lfe_ras``
                and ``lfe_npc_p1``, and the glue between them
``lfe_tcache``  whole, with its macros, and its parts ``lfe_tcache_lookup``,
                ``lfe_tcache_select`` and ``lfe_tcache_write`` alone
``lfe_ftq``     at 24 entries (``DEPTH`` 24, ``IDX_W`` 5), half its depth
==============  ===========================================================================

The glue of next-PC select holds the history folds, the training fan-out, the two
return-stack action rows and the select of the next PC (about 60,000 cells). It is synthesized
with the parts as black boxes, and each part pin then becomes a port of the glue, so the glue
gets the same port budget as a part and has about 7,500 port bits. A path that crosses from
one part through the glue to another is therefore timed whole in synthesis only. The reduced
FTQ keeps every field and port of the entry, and its entry reads are one mux level shorter
than at 48 entries.

In the units with macros, the macros stand in columns along the left and right core
edges and the logic fills the space between them. Every fakeram pin lies on one edge of its
macro, so the left columns are mirrored and all pins face the logic. Each column is centred on
the core height, so no macro pin is more than half the core height from the middle of the
unit, and a column that is full continues in a second column further in. The halo around a
macro is 2 um.

==============  ====================================  ====================================
Unit            Left side (edge, then inward)         Right side (edge, then inward)
==============  ====================================  ====================================
``lfe_btb``     bank 0                                bank 1
``lfe_tage``    bank 0, base table, then T1 to T6     bank 1, base table, then T1 to T6
``lfe_itt``     bank 0                                bank 1
``lfe_tcache``  data row 0, then the tag RAMs of      data row 1, then the tag RAMs of
                ways 0 to 3                           ways 4 to 7
``lfe_icache``  data half 0 of the four ways          data half 1, then the probe tags, then
                                                      the fetch tags
==============  ====================================  ====================================

A whole-unit run of next-PC select (``make pnr-lfe_npc``) would keep each bank's BTB, TAGE
and ITT on one side, with the BTB at the edge. We have not run it.

The placement follows the read paths that the pipeline names:

* The BTB, TAGE and ITT are all read in P0 and their data is registered in P1, inside each
  part. One bank stands on each side, so that neither bank's read crosses the other's macros.
* The trace tag read (1.94 ns from the tag macro clock to the P1 registers in synthesis) is
  tighter than the trace data read (0.76 ns), so the tag RAMs take the inner columns of the
  trace cache and the data rows the edges.
* The fetch tags feed the F1 hit compare, which selects the way of the I-cache read, so they
  take the innermost column. The probe copy, which serves installs, invalidations and the
  prefetch probe, stands between them and the data.
