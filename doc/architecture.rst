Larawag-IFU microarchitecture
=============================

Larawag-IFU is a decoupled front end. A two-stage prediction pipeline (P0, P1) writes fetch
blocks into a 48-entry fetch target queue (FTQ). A fetch pipeline (F0 to F3) drains the FTQ in
order through the ITLB, the I-cache, predecode and eight decoders into a micro-op queue that
feeds rename eight lanes wide. One clock and one synchronous active-low reset cover the whole
block. The port-level behaviour is specified in *Larawag-IFU interface specification*
(``doc/interface.rst``). This note describes how the RTL meets it.

The trace cache, its fill unit, the main BTB, TAGE, the return-address stack, prefetch and the
I-cache prefetch port are not built yet. The FTQ entry already carries the fields they need
(folded-history snapshot, RAS checkpoint), and P1 has the place where their results join.
Where this note describes those units it says so.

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
     - ``rtl/lfe_npc.v``
     - P0 and P1: 64-entry micro-BTB, next-PC select, taken-path history ring
   * - ``lfe_ftq``
     - ``rtl/lfe_ftq.v``
     - 48 entries, redirect register, truncation and repair, ordered commit, training read-out
   * - ``lfe_fseq``
     - ``rtl/lfe_fseq.v``
     - F0 and F1 control: takes FTQ entries in order, ITLB and I-cache requests, miss retry,
       fetch buffer
   * - ``lfe_itlb``
     - ``rtl/lfe_itlb.v``
     - 48-entry fully associative ITLB, permission checks, walker port, sfence.vma, context
   * - ``lfe_icache``
     - ``rtl/lfe_icache.v``, ``rtl/lfe_icache_fill.v``
     - 64 KB 4-way I-cache, four fill buffers, AXI read master, invalidation, fence.i, kills
   * - ``lfe_predecode``
     - ``rtl/lfe_predecode.v``, ``rtl/lfe_rvc_expand.v``
     - F2: instruction boundaries, RVC expansion, straddle carry, transfer check, decode redirect
   * - ``lfe_decode``
     - ``rtl/lfe_decode.v``, ``rtl/lfe_decode_lane.v``
     - F3: eight RV64GC decoders, illegal-instruction tagging
   * - ``lfe_uopq``
     - ``rtl/lfe_uopq.v``
     - micro-op queue (32 entries) and the rename interface
   * - ``lfe_regs``
     - ``rtl/lfe_regs.v``
     - register port, control register, hart ID, performance counters
   * - RAM wrappers
     - ``rtl/lfe_ram_1rw.v``
     - single-port arrays, tiled onto ASAP7 fakeram macros above 4,096 bits, flops below

Macro simulation models live in ``rtl/sim/`` and are listed only in the simulation file lists.
Bound checkers live in ``rtl/chk/`` (one per unit, ``lfe_<unit>_chk.sv``, bound from
``rtl/chk/lfe_binds.sv``).

Pipeline
--------

========  ============================================================================
Stage     Work
========  ============================================================================
P0        ``pc_reg`` holds block start A. The micro-BTB (keyed by A) gives the block end,
          exit kind, and next start. The next-PC mux picks, from highest priority:
          FTQ repair (back-end or decode redirect), P1 override, micro-BTB, sequential.
P1        Forms the final block for A and writes the FTQ entry at the end of the cycle.
          In this landing P1 takes the micro-BTB result as it is and never overrides.
F0        ``lfe_fseq`` takes the oldest unfetched FTQ entry, looks up the ITLB (flops,
          combinational) and presents the window's PA to the I-cache macros.
F1        I-cache tag and data macros are read for all four ways, compared and selected.
          The 32 bytes enter the fetch buffer (up to four bundles).
F2        ``lfe_predecode`` aligns up to eight instructions of the head bundle, expands RVC,
          checks the block's prediction, and registers the group.
F3        ``lfe_decode`` decodes the registered group combinationally, and the micro-op
          queue writes it at the end of the cycle (straight into its output register when
          empty).
========  ============================================================================

A back-end redirect is registered in the FTQ at edge 0. In cycle 1 the FTQ truncates the named
entry and drives the repair, and P0's PC is loaded at edge 1. P0 runs in cycle 2, P1 in cycle 3
and the FTQ entry is written at edge 3. F0 reads it in cycle 4, F1 in cycle 5, F2 in cycle 6, F3
in cycle 7, and the first micro-op sits in the queue's output register from edge 7 and
transfers at edge 8. This is exactly the specification's limit of 8 cycles for an I-cache hit,
so no stage may be added on this path. The plan's early ITLB start in cycle 1 is not built, and
it would give one cycle of margin.

The raw redirect valid flushes F0 to F3, the fetch buffer, predecode state and the micro-op
queue at edge 0 itself. Every micro-op in the front end is younger than every micro-op already
delivered, and a back-end redirect names a delivered micro-op, so a back-end redirect flushes the
whole fetch pipeline and queue.

Fetch blocks
------------

A window block starts at any 2-byte-aligned PC (A) and lies in A's 32-byte window W (the
*window base* is ``A & ~31``). Its end is given in halfwords from W by ``end_hoff`` (1 to 17):
the block holds every instruction that starts at or after A and ends at or before
``W + 2 * end_hoff``. ``end_hoff = 17`` means the last instruction starts at ``W + 30`` and
straddles into the next window, and then F0 issues two requests for the block (the window and
the continuation ``W + 32``, whose first two bytes are the upper half). A block has at most 16
instructions. ``taken`` says the last instruction is a predicted taken transfer of ``kind``, and
``next_pc`` is the predicted start of the following block (the exit target, or
``W + 2 * end_hoff`` when not taken).

Without a micro-BTB hit P0 predicts ``end_hoff = 16``, not taken, ``next_pc = W + 32``.

Instruction positions inside a block are slots, numbered from 0 in program order.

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
the target, and trains the block as ``end_hoff = 17``, not taken. Returns that the micro-BTB did
not predict are left to the back end until the RAS lands.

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

Flush and repair signals
------------------------

===================  ========================================================================
Signal               Meaning
===================  ========================================================================
``be_flush``         ``s_redirect_valid`` at the port, clears F0 to F3, the fetch buffer,
                     predecode state and the micro-op queue at that edge
``rep_valid``        from the FTQ, the cycle in which a registered back-end redirect or a
                     decode redirect is applied; F0, F1 and the fetch buffer clear at its edge
``rep_*``            target, corrected entry for micro-BTB training, history pointer to
                     restore, and the bits to shift in
===================  ========================================================================

A back-end redirect and a decode redirect registered in the same cycle: the back-end redirect
wins and the decode redirect is dropped, because ``be_flush`` one cycle earlier already cleared
predecode.

Unit interfaces
---------------

Widths and field layouts are in ``rtl/lfe_defs.vh``. ``blk`` buses use the ``LFE_BLK_*``
layout, predecoded lanes the ``LFE_PDI_*`` layout and micro-ops the ``LFE_UOP_*`` layout.
Every unit has ``clk`` and ``rst_n``.

lfe_npc
~~~~~~~

=====================  =====  ===================================================================
Port                   Dir    Meaning
=====================  =====  ===================================================================
``rep_valid``          in     repair this cycle
``rep_none``           in     the redirect named no entry (restore the committed history)
``rep_target``         in     next fetch PC
``rep_train``          in     train the micro-BTB with ``rep_blk``
``rep_blk``            in     corrected block (start, end, taken, kind, next)
``rep_hist_ptr``       in     history pointer to restore
``rep_hist_push``      in     shift ``rep_hist_bits`` in after restoring
``rep_hist_bits``      in     two history bits
``ftq_wr_valid``       out    P1 block ready
``ftq_wr_ready``       in     FTQ not full
``ftq_wr_blk``         out    block
``trn_valid``          in     an entry commits (keeps the committed history pointer)
``trn_blk``            in     the committed entry
=====================  =====  ===================================================================

The micro-BTB has 64 entries in flops, fully associative and tagged with the block start
``VA[63:1]``. An entry holds the block's ``end_hoff``, its exit kind, a taken bit, the taken
target and a 2-bit counter, and only valid bits and the replacement pointer are reset. On a hit
P0 predicts taken when the kind is conditional and the counter is 2 or 3, or when the kind is
not conditional and the taken bit is set. The next PC is then the stored target, or else
``W + 2 * end_hoff``. Without a hit the block is sequential to the window end.

Training takes the corrected block of a repair that trains (``rep_train``). A block whose end
does not lie after its start is never written. When an entry for the start exists with the same
end and kind, a conditional exit moves the counter up on taken and down on not taken, saturating
at 3 and 0, and a not-taken update keeps the stored target. Every other update rewrites the
entry whole: the counter becomes 2 for a taken conditional exit, 1 for a not-taken one, and 3 or
0 (taken or not) for other kinds. A start without an entry takes the slot named by a round-robin
pointer, which is 0 after reset and advances on every new allocation.

P0 hands a block to an empty P1 even while ``ftq_wr_ready`` is low, and ``ftq_wr_ready`` is low
in every repair cycle. Training written in a repair cycle is seen by P0 in the next cycle. A
repair that names no entry neither trains nor pushes history bits.

The history ring is ``ghist_ring_reg`` (``LFE_GHIST_LEN`` bits) with write pointer
``ghist_ptr_reg``. A taken transfer writes its two bits at the pointer and advances it by two.
The observation checker reads the newest ``LFE_GHIST_OBS_W`` bits below the pointer. A
block's ``hist_ptr`` is the pointer before its own bits, and the ring is written when P0 passes
the block to P1. The committed pointer is the committed entry's ``hist_ptr``, plus 2 when its
exit is taken, and a commit in the same cycle as a repair that names no entry applies first.

lfe_ftq
~~~~~~~

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``s_redirect_*``           in     top-level redirect port, registered here
``s_commit_valid``,        in     top-level commit port
``s_commit_ftq_idx``
``bpu_wr_valid/ready/blk`` in     P1 write (ready is low when full or while repairing)
``fetch_valid``            out    an unfetched entry exists
``fetch_ready``            in     F0 takes it
``fetch_idx``, ``fetch_blk`` out  the oldest unfetched entry
``pf_valid/ready``,        out/in prefetch pointer read port (no consumer yet, ready tied low)
``pf_idx``, ``pf_blk``
``dec_rdr_*``              in     decode redirect from predecode (valid, idx, slot, at, pc,
                                  target, end_hoff, taken, kind)
``rep_*``                  out    repair, see above
``trn_valid/idx/blk``      out    committed entry, one per cycle, for training
=========================  =====  ===============================================================

A redirect names an entry by index. Truncation sets the BPU pointer to the entry after it (or to
the entry itself for *At* at slot 0, which removes the entry), and the fetch and prefetch
pointers to no further than the BPU pointer. The named entry is rewritten with the corrected end,
direction, kind and next PC. A redirect that names no entry empties the FTQ. Commit advances
the commit pointer first, so a redirect may name the entry committing in the same cycle.

The named entry is rewritten as follows. ``E`` is the instruction's end in halfwords from the
entry's window base (``pc[4:1]`` plus 1 or 2), and ``P`` its start (``pc[4:1]``).

============  ==============  =============  ========  ==================  ==================
Redirect      ``end_hoff``    ``taken``      kind      ``next_pc``         trains micro-BTB
============  ==============  =============  ========  ==================  ==================
Branch        ``E``           resolved       resolved  target              yes
After         ``E``           0              NONE      target              no
At            ``P``           0              NONE      instruction's PC    no
decode        predecode's     predecode's    its       predecode's target  yes
decode At     ``P``           0              NONE      instruction's PC    yes, as end 17,
                                                                           not taken, next
                                                                           ``W + 34``
============  ==============  =============  ========  ==================  ==================

Removal (At at slot 0) is decided by the slot. If the entry commits in the same cycle it is not
removed and stays as an empty committed block. A commit is ignored when the entry was never
fetched, and a checker flags it. The training read-out (``trn_valid``, ``trn_blk``) comes one
cycle after the edge at which the commit is sampled, and shows the corrected exit when a redirect
naming that entry was sampled at the same edge. The prefetch pointer is dragged along with the
fetch pointer while ``pf_ready`` is low. The undefined redirect kind 3 is treated as Branch.

lfe_fseq
~~~~~~~~

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``fetch_*``                in/out FTQ fetch port
``be_flush``, ``rep_valid`` in    flushes
``tlb_lk_valid``, ``tlb_lk_va`` out ITLB lookup in F0
``tlb_lk_hit``, ``tlb_lk_fault``, in combinational result: hit with PA, or fault with code;
``tlb_lk_exc``, ``tlb_lk_pa``     neither means a walk is pending, retry
``ic_req_valid/ready``,    out/in F0 window request (``pa[47:5]``)
``ic_req_pa``
``ic_resp_*``              in     F1 result (valid, hit, err, fwd, data, set, way)
``kill_valid/set/way``     in     I-cache kill broadcast, marks matching bundles unfit
``fb_*``                   out    head bundle of the fetch buffer (see below)
``fb_pop``                 in     predecode consumed the head bundle
=========================  =====  ===============================================================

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
sees repeated and cancelled lookups. A cancelled lookup can start a fill early, as a prefetch
would, or take the one error answer of a failed fill, and then the real request misses, fetches
again and gets the error itself. This costs time and never correctness. A faulting first
window makes a bundle with ``exc`` set and no data, after which F0 issues nothing until the next
flush. An error on a continuation window marks only the continuation.

lfe_itlb
~~~~~~~~

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``lk_*``                   in/out lookup, see fseq
``s_redirect_valid``       in     context is sampled from ``s_ctx_*`` on a redirect
``s_ctx_priv``, ``s_ctx_satp`` in context port
``ctx_priv``               out    current fetch privilege (for ARPROT)
``s_sfence_*``             in/out sfence.vma port
``m_ptw_req_*``,           out/in walker port, one walk outstanding
``s_ptw_resp_*``
``miss_event``             out    a walk was issued
=========================  =====  ===============================================================

lfe_icache
~~~~~~~~~~

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``req_valid/ready/pa``     in/out F0 window read; ready is low in an install cycle and in reset
``resp_valid``             out    F1 result of the request accepted in the previous cycle
``resp_hit``               out    data valid (from the arrays, or forwarded when ``resp_fwd``)
``resp_err``               out    the line's fill ended in SLVERR or DECERR
``resp_fwd``               out    data came from a fill buffer (never a trace source)
``resp_data``              out    32 bytes
``resp_set``, ``resp_way`` out    source location of a hit from the arrays
``kill_valid/set/way``     out    an install replaced a valid line, or an invalidation hit
``s_fencei_*``,            in/out fence.i, L2 invalidate, AXI4 read master
``s_inval_*``, ``m_axi_*``
``priv``                   in     for ARPROT
``miss_event``             out    a fill buffer was allocated for a demand miss, in the cycle of
                                  the miss response
=========================  =====  ===============================================================

Replacement uses a 3-bit tree per set. The victim, chosen when the buffer is allocated, is an
invalid way, else the tree's choice, else any way, where a way that a live fill of the same set
has already claimed is never taken and the lowest index wins among equals. A miss allocates a fill buffer if none holds the line and one is free, and
reports a miss. The
requester retries. A retry of a line whose critical half has arrived is a forwarded hit. A fill
that ended in error answers the next lookup of its line with ``resp_err`` and is then freed (a
flush also frees it).

lfe_predecode
~~~~~~~~~~~~~

=========================  =====  ===============================================================
Port                       Dir    Meaning
=========================  =====  ===============================================================
``fb_*``, ``fb_pop``       in/out head bundle
``uopq_free``              in     free queue entries; a group is emitted only when at least 16
``pd_valid``               out    registered lane valid mask, packed from lane 0
``pd_lane``                out    eight ``LFE_PDI_W`` lanes
``pd_src_*``, ``pd_unfit`` out    trace-source sideband of the group
``dec_rdr_*``              out    registered decode redirect
``be_flush``, ``rep_valid`` in    flushes
``kill_valid/set/way``     in     marks held bytes unfit
=========================  =====  ===============================================================

lfe_decode
~~~~~~~~~~

Combinational: ``pd_valid``, ``pd_lane`` in, ``uop_valid``, ``uop_lane`` (eight ``LFE_UOP_W``
lanes) out. The predecoded fields pass through unchanged.

lfe_uopq
~~~~~~~~

``in_valid`` (packed from lane 0) and ``in_uop`` from decode; ``free_count``; ``be_flush``;
``m_uop_valid``, ``m_uop_ready`` and the eight output lanes. The output lanes are registers.

lfe_regs
~~~~~~~~

The register port, ``hart_id``, ``tc_disable`` out, and one event input per counter.

Rules for the units not built yet
---------------------------------

The trace cache, its fill unit, the main BTB, TAGE and the return stack are not built. Their
rules below are fixed now, because the review of the plan and the protocol models depend on
them. Each has a planned test in *Larawag-IFU test plan*.

* A trace line ends at eight micro-ops, after its third transfer, after any ``jalr``, after a
  direct call, before a faulting or illegal instruction, and before a fourth source I-cache
  line. Every block therefore has at most one return-stack action, at its exit.
* The fill unit closes the open line before any micro-op that does not follow its
  predecessor's recorded next PC, and drops the line when a redirect of any kind names a point
  at or before its last micro-op, including a redirect in the cycle in which the line
  completes. Micro-ops from a forwarded fill half, and groups marked unfit, are never trace
  sources.
* An I-cache kill (set, way) kills every trace line that records it, the open line, every
  queued line, and the write in progress (tag read-modify-write and data write); a data write
  in a kill cycle sets no valid bit. fence.i, every sfence.vma and setting ``TC_DISABLE`` clear
  every trace valid bit, empty the write queue, cancel the write in progress, drop the open line
  and mark F0 to F3 unfit. F0 is included because a block in F0 can hold the old translation
  when sfence.vma is accepted.
* When a trace way is rewritten or killed, every unfetched FTQ entry that names it is marked,
  and a marked entry takes the name-mismatch redirect whatever name it finds.
* The first prediction read after a redirect has priority over trace-tag writes and
  training. An interrupted tag read-modify-write restarts, and a training update waits or is
  dropped, so the trace-hit redirect limit of 5 cycles holds.
* The return stack is a 32-entry commit stack and a 64-entry linked speculative buffer whose
  entries carry their depth and a generation bit in every link. A top or link that names a
  freed entry resolves to the commit stack at that depth.
* A bound checker will assert that every I-cache location recorded by a valid trace line, the
  open line, the write queue or the write in progress is valid in the I-cache.

The fill, invalidation, fence.i and kill protocol, with these trace-side rules, is model-checked
as described in *Model checking of the fill and kill protocol* (``doc/model_results.rst``).

RAMs
----

``lfe_ram_1rw`` has parameters ``DEPTH`` and ``WIDTH`` and ports ``ce``, ``we``, ``addr``,
``wdata``, ``rdata``. Read data appears in the cycle after the access and holds until the next
access. At or under 4,096 bits it is flops. Above that it tiles the fakeram shape named by its
``MACRO`` parameter and refuses (``$error`` at elaboration) a shape that does not tile.

===================  ============================  =============================
Array                Organization                  Macros
===================  ============================  =============================
I-cache data         4 ways x 2 halves x 256 x 256  8 x ``fakeram7_256x256``
I-cache tags         2 copies x 4 ways x 256 x 34   8 x ``fakeram7_256x34``
===================  ============================  =============================

Valid bits, replacement state, the micro-BTB, the ITLB, the FTQ and the history ring are
flops and are reset.
