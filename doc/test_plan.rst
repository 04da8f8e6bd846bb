Test plan
=========

Every test is self-checking, runs on fixed seeds with assertions on, and ends with a cycle
watchdog. Expected values come from models written from *Larawag-IFU interface specification*
and *Larawag-IFU microarchitecture*, never from the RTL. The bound checkers in ``rtl/chk/`` run in
every test that includes their unit.

Unit testbenches
----------------

Only the hardest units have a testbench of their own. The other units are tested at the top
level. ``test-tb`` checks the testbench's own return-stack model against hand-worked cases
(wrap past 32 entries, saturation at 63, every transfer kind).

==================  ==================  ============================================================
Target              Unit                What it drives
==================  ==================  ============================================================
``test-ftq``        ``lfe_ftq``         random single and paired BPU writes, single and double
                                        fetch takes and one or two ordered commits a cycle, all
                                        three redirect kinds (also on the older or younger
                                        committing entry and naming no entry), decode redirects,
                                        full and empty, reset in mid-traffic and every input in the
                                        first cycle after reset
``test-npc``        ``lfe_npc``         micro-BTB allocation, counters and replacement, no-bubble
                                        taken exits, FTQ-full stalls, history ring writes and
                                        repair, reset in mid-traffic
``test-ras``        ``lfe_ras``         random blocks of up to three pushes and an exit action
                                        against a model of the stack rule, summaries that differ
                                        (the override in the block's first P1 cycle), repairs
                                        that keep some or all of the block's own pushes, repairs
                                        naming no entry and of a committing block, depths through
                                        63, with ``lfe_ras_chk`` bound
``test-icache``     ``lfe_icache``      random hit and miss streams with retries, AXI latency,
                                        backpressure, interleaved beats and error responses,
                                        invalidations and fence.i racing fills, kills, flushes,
                                        ``trace_hold`` in runs and pulses of up to eight cycles
                                        after a repair and in repair cycles, reset in
                                        mid-traffic, and one directed test for each I-cache
                                        counterexample of the protocol models
``test-predecode``  ``lfe_predecode``   random mixed RVC and 32-bit code against an independent
                                        expansion table, right and wrong predictions, straddles
                                        with and without a faulting continuation, first-window
                                        faults, credit stalls, flushes and kills
``test-regs``       ``sw/lfe_regs.h``   a C compile of the header with one static assertion per
                                        offset of the RTL's register map and of the register table
                                        in the interface specification, the ``TC_DISABLE`` bit and
                                        the hart ID width, and a count of the offsets on each side
==================  ==================  ============================================================

``test-ftq``, ``test-icache``, ``test-predecode`` and ``test-tcache`` run random traffic on seeds
1 to 6, and ``test-ras`` on seeds 1 to 4. Three targets also run directed tests:

* ``test-npc``: ``reset_start``, ``sequential``, ``taken_stream``, ``counter``, ``rewrite``,
  ``straddle``, ``repaired``, ``replacement``, ``bad_end``, ``tag``, ``stall``,
  ``stall_repair``, ``history``, ``returns`` and ``trace``, then ``reset_traffic`` on seeds 1 and 2 and
  ``random`` on seeds 1 to 6.
* ``test-icache``: one test for each I-cache case of the protocol models (``error_first_beat``,
  ``install_after_inval``, ``inval_without_install``, ``fencei_install_cycle``,
  ``kill_f1_result``, ``valid_bits_f0``), and the prefetch tests ``pf_hit``, ``pf_join``,
  ``pf_inval_race``, ``pf_fencei_race``, ``pf_error``, ``pf_keep_demand``, ``pf_drop`` and
  ``pf_reset``, then ``cancel_no_alloc`` (a lookup cancelled behind a miss allocates nothing
  when a buffer frees, and the retried older block takes that buffer) and ``restart_install``
  (the first request after a redirect and its repairs, or after a repair alone, meets completed
  fills and is accepted, and repairs every fourth cycle hold no install more than two cycles)
  and ``trace_hold_repair`` (a fill that completes in the first cycle of an eight-cycle
  ``trace_hold`` run is installed in the first cycle after the run, in a second repair inside
  the run with ``trace_hold`` still high, or in a cycle in which ``trace_hold`` drops alone).
* ``test-bpu`` and ``test-tcache``: the runs listed in their sections below.

A run that fails stays in its list, and it does not fail the target when the README's known
issues name it. Each name covers exactly one run, so another run of the same test that starts
failing still fails the target:

* a top-level run is listed under its own name, which holds the program or case and the seed or
  variant (``loops_s2``, ``rand_3_tctoggle``),
* a run of the predictor testbench is listed as ``bpu-<test>-<seed>``,
* a failure seen only in another build is listed under that build's tag and the run
  (``coverage-<run>``).

The other unit testbenches accept no listed failure. ``dv/scripts/summary.py`` matches names
exactly. It takes a listed name without a hyphen as a top-level run, because the names of
targets, risks and unit runs carry one. The targets of ``dv/dv.mk`` give it every top-level run
of the makefiles, and it prints a note for every listed run that is none of them, so that a
renamed or misspelt entry is seen. Called without that list, it notes every listed run that the
target did not run. ``test-bpu`` prints the same note for a listed ``bpu-`` name that is no run
of its list.

Predictor unit testbench
------------------------

``test-bpu`` (``dv/bpu/``) runs ``lfe_npc``, with TAGE, the BTB, the ITT and the return stack
inside it, and ``lfe_ftq`` as its queue. A model of fetch and the back end takes FTQ entries,
applies the predecode check of each window block, delivers the line of each trace block,
executes a synthetic program on the correct path and drives the redirect and commit ports. The
model is written from the specification and knows nothing of the predictors' internals.
Prediction quality is measured in every run, and only the learning runs put a limit on it.

In the runs that name a share of stored lines, a trace-cache stand-in drives the ``tc_*``
inputs. It follows the block that ``tc_lk_valid`` loads into P0 and ``tc_adv`` moves to P1, and
presents the stored line of that start, selected by ``tc_pred`` under the rules of
``lfe_tcache``. One line is stored per start, for a fixed share of the program's instruction
addresses. A line is built along the program with each branch's likely direction (or a fixed
draw for a random one) and ends after eight micro-ops, after its third transfer or after any
``jalr`` kind, so it embeds conditional branches, ``jal`` and direct calls. ``tc_xret`` carries
the return address of each ``CALL`` record. It is connected when ``lfe_npc`` has the port, so
the testbench also builds on a design without it. Lines never change, so fetch never sees a
name mismatch. A trace block is delivered as the line's first ``TLEN`` micro-ops, each leading
to the next on the recorded path and the last carrying the block's exit.

In ``pair_loops``, ``leaf_sites`` and ``nested_calls`` the stand-in allocates a line only once
the correct path has fetched its start, and the lookup decides whether it is there. Their
programs are fixed, so the first pass runs on window blocks against a cold BTB and gives the
decode and back-end Branches that every run needs. The later passes are trace blocks as before.

The program is generated from the seed. It has functions of compressed and 32-bit
instructions, biased, patterned and counted branches, calls, indirect calls, jump tables,
returns, coroutine returns, and a recursive function whose depth is drawn again at each
outermost call. It crosses a 512 KB region boundary. Away from the laid-out code every
halfword decodes as a 16-bit non-transfer, so wrong paths always decode.

The checks are these:

* In the cycle after every repair, the newest 64 bits of ``ghist_ring_reg`` below
  ``ghist_ptr_reg``, and ``top_addr`` and ``top_depth`` of the return stack, equal the model's.
  For a back-end redirect that names an entry the model holds the correct path up to the
  redirect point, for one that names nothing the committed path, and for a decode redirect the
  speculative state at the named block's start with the corrected exit applied. The return
  stack model is the circular stack of *History and return stack*, which takes every call of
  a trace block in slot order, so a repair inside a block with embedded calls expects the
  pushes before the redirect point.
* A trace block written to the FTQ equals the selection presented in its P1 cycles: line,
  length, path, partial bit, records, exit kind and direction, and next PC. A ``jalr`` exit
  may take another target, and its record's pair must then be hashed from that target. The
  pairs are those of the taken records in order. A return exit takes the stack top after the
  block's own embedded pushes, and a call exit pushes the exit's fall-through. The
  speculative model applies the block's actions in slot order.
* Every block written to the FTQ starts where the one before ends and continues its history
  pointer. It ends after its start, and when not taken it has the sequential next PC and kind
  ``NONE`` or ``COND``. It carries the exit's history pair, and its records lie inside the block
  in program order with the exit last. A predicted return takes the stack top.
* Two blocks whose newest 256 history bits are equal have equal fold snapshots.
* The FTQ hands out entries in write order with the block as written, refuses writes when full
  and in repair cycles, and reads out commits in order.
* The delivered correct-path stream follows the program.
* Every block written after a reset and up to the first commit carries TAGE metadata with
  every useful bit clear, because reset clears them and only training can set one. The first
  reset of every run starts from random flop values.
* A monitor bound into ``lfe_tage`` models the training of both committed blocks of a cycle
  from their metadata and resolved directions, by the rules of *Larawag-IFU
  microarchitecture*, "lfe_tage", with its own copy of the write queue and its own allocation
  register. From the design it takes only the hashed rows and tags and the cycles of push, drop
  and write. It checks that a block with a write is queued, or dropped when the queue holds
  eight, that every queued write set (counters, useful bits, allocation, base) equals the
  model's, and that the write leaving the queue equals the model's oldest one. The provider's
  step starts from the newest waiting write of the same entry (same table, bank, row and tag,
  or the same base row and bank), and the older block of the same cycle counts as newer than
  any queued write. A newer waiting write with another tag in the provider's row means no
  provider write. ``learn_biased`` must queue at least one step.
* TAGE, the BTB and the ITT never hold ``lk_ready`` low in two cycles running or with
  ``lk_prio``, as seen by a monitor bound into each unit. The BTB, ITT and return-stack
  checkers are bound as well. The TAGE checker takes internal names and runs only in the full
  design.

Inputs are random while reset is asserted, and unit outputs in reset are only counted, as in
``test-ftq``. A mispredicted block is a committed block that a back-end Branch or a decode
redirect corrected, counted after the first quarter of the run.

==================  ==========================================  ====================================
Run                 What it drives                              Required
==================  ==========================================  ====================================
``random``          the mixed program, random fetch stalls,     every redirect kind at the port, a
                    replays, After restarts, redirects naming   redirect naming nothing, decode
                    nothing, commit stalls that fill the FTQ    Branch and At, a commit meeting a
                                                                redirect of its own entry, a full
                                                                FTQ, a predicted return
``slots``           runs of compressed code, so that blocks     At and After repairs at every slot
                    reach 16 instructions, with At and After    from 0 to 15
                    at a high rate from slot 11
``deep_calls``      recursion 20 to 90 deep, commit 40 to 120   a restore with 33 or more live
                    cycles after delivery, replays of returns   pushes, a restore after the buffer
                                                                wrapped, a repaired top that a
                                                                deeper chain overwrote
``ras_wrap``        recursion 32, 33, 40, 41, 64, 70 and 96     the same, and a repair at depth 63
                    deep in turn, commit 60 to 150 cycles
                    after delivery
``backpressure``    commit in the first cycle allowed, fetch    a commit together with a block write
                    always ready, many branches                 in a quarter of the cycles, TAGE
                                                                refusing a lookup at least once
``reset_traffic``   reset every 1,500 to 5,000 cycles, the      a reset in traffic, a redirect in
                    first redirect in the first cycle after     the first cycle after reset
                    reset
``learn_biased``    one loop with branches 99.5 % biased        at most 30 mispredicted blocks per
                                                                thousand
``learn_calls``     calls and returns in a loop                 at most 30 mispredicted blocks per
                                                                thousand
``embedded_calls``  short functions full of calls, three        blocks with one, two and three
                    starts in four holding a line, partial      pushes, a return to its own push,
                    hits, commit held back for 150 to 400       partial hits ending before, just
                    cycles at a time, At and After at 4 %       after and later than an embedded
                                                                call, Branch, After and At at
                                                                every slot 0 to 7 of a block with
                                                                an embedded call, decode At
``found_calls``     main calls 240 functions of 96 bytes slot   After and At at a call found by a
                    by slot, each starting a window with its    decode redirect at every slot 0 to
                    call, return or co-routine at slot 0 to     15 of a window block, After and At
                    15, nine calls, three returns and three     after a Branch at a return and a
                    co-routines at each slot, three of the      co-routine that the BPU missed at
                    nine calls starting a line, no random At    every slot 0 to 15, After and At at
                    or After ahead of a transfer that the BPU   a call at every slot 0 to 7 of a
                    missed in its block, and at every missed    trace block
                    transfer and every call of a trace block
                    the After or At that is still unreached
                    there, else After, At or neither in turn
``found_returns``   main calls 192 functions of 64 bytes in     After and At after a Branch at a
                    six rounds, each round a return and a       return and a co-routine that the
                    co-routine at every slot 0 to 15 of a       BPU missed at every slot 0 to 15 of
                    window, window blocks only, no After that   a window block
                    jumps to a function start
``itt_targets``     four sections, each with branches of        at most 20 missed indirect jumps
                    period 2 and 3 and an indirect jump whose   per thousand after warm-up
                    target they select, window blocks only
``learn_period``    one loop branch taken three times and       at most 5 mispredicted blocks per
                    then not taken                              thousand
``learn_phases``    six branches of period 2 to 4, new          at most 10 mispredicted blocks per
                    patterns after a reset at half time         thousand, from an eighth of the
                                                                run after the reset
==================  ==========================================  ====================================

The limits of the last four runs follow from the specification. Their programs use 4-byte
instructions from an aligned base, so no instruction straddles a window and no window holds more
than the four transfers that a BTB way keeps. Every branch is periodic, and the history seen by
the tables tells its phases apart (the period program places its two taken transfers so that
their pairs differ). Once trained, every prediction comes from a saturated tagged counter or
from an ITT entry of its own, so the steady state has no mispredicted block. A lost counter
step from two copies in flight, or a dropped training update, only delays learning. The limits
leave a few mispredictions per thousand for these. This does not hold for every draw: the
second phase of ``learn_phases`` seed 1 gives two histories with opposite outcomes the same T6
row and tag, and T6 has no table above it, so one pass in twelve stays mispredicted (a known
issue), and the first phase of that seed has a branch that no history length tells apart,
which is not measured. The indirect runs fail their stimulus when
one block start and history lead to two targets, or when five contexts of the warm program
share a four-way ITT set, because the limit does not hold then. The list runs seed 2 of
``itt_targets``. Seeds 2 and 3 of ``learn_phases`` place a patterned branch at the very end
of a window, so that blocks run through it not taken and the BTB must keep it for the next taken
outcome.

The test ``itt_trace_exits`` runs the same program with lines at three starts in five, so that
trace blocks end at the jump, and also limits the jumps at a trace exit. The list runs seed 1.
We also ran seed 1 of ``itt_targets`` and seeds 2 to 6 of ``itt_trace_exits``, and none of them
puts five contexts in one set.

In ``found_calls`` an After at a non-transfer may jump to a function start. The jump empties
the call stack, so that function's return goes to the program entry and main starts again, and
a run may never reach the calls of the last slots. ``found_returns`` makes no such jump. The BTB
learns each return and co-routine at its first call, so every round gives one miss of each at
every slot, and the first two rounds give the After and the At. A random At can squash a missed
transfer before its Branch, and the later rounds make up for it.

Trace cache unit testbench
--------------------------

``test-tcache`` (``dv/tcache/``) runs ``lfe_tfill`` and ``lfe_tcache`` together, with the fill
unit's write port wired to the trace cache as in ``lfe_top``. The testbench plays next-PC
select, the FTQ, the fetch sequencer, the I-cache and the back end. Its model is written from
the port rules of the two units and their sections of *Larawag-IFU microarchitecture*, and
it knows nothing of their internals. The bound checkers of both units run, with the I-cache
valid bits taken from the testbench's I-cache.

The stimulus is a program generated from the seed: regions of compressed and 32-bit code in a
low and a high cluster of the address space, with biased conditional branches, ``jal``, calls,
every ``jalr`` kind and illegal instructions. The regions share I-cache sets, so installs
replace valid lines. A walker follows the predicted path and cuts it into FTQ window blocks
and groups of up to eight micro-ops, each with its I-cache location, some of them forwarded or
unfit, and some blocks become trace blocks (``tr_valid`` in their delivery cycle, ``fl_gap`` on
the next group) or fetch faults.

The checks are these:

* Every line the fill unit hands over is compared field by field with the model's line, in
  queue order. The model cuts lines by the rules of ``lfe_tfill`` and keeps the write queue
  with its push-outs, so a line that is missing must have been dropped by a rule, and
  ``drop_event`` must match the drops.
* ``lk_ready``, ``wr_ready``, ``wr_abort``, ``sel_hold``, ``fill_event``, ``kill_event`` and
  ``chg_vec`` are compared in every cycle with a model of the writer, the valid bits, the
  replacement trees and the candidates held in P0 and P1. ``sel_hold`` is the model's write
  hold, and the random runs must see it end at a miss, at the read of the selected line and at
  its eighth cycle.
* For every block in P1 the selection is compared with the one computed from the model's lines
  and ``p1_pred`` (miss, full hit, partial hit with its prefix and exit), in every P1 cycle.
  The model keeps each line's disagreement count and makes lookups miss in a run as the unit
  section says, and the random runs must reach such a forced miss and a tag write beside a
  lookup.
* Every data read is checked for ``rd_ok``, and ``rd_uops`` must equal the line written there
  when ``rd_ok`` is high. Reads come from P1 selections marked by ``chg_vec`` as the FTQ does,
  and from random sets, ways, names and marks.

Where the unit sections leave an outcome open the model accepts both. A read of a line changed
in the read cycle may follow the port rule (valid bit in R) or the unit's section (valid bit
in R + 1), and ``kill_event`` may stay low when a clear meets the kill.

==========================  ===============================================================
Run                         What it drives
==========================  ===============================================================
seeds 1 to 6                random traffic in busy and calm phases: back-end redirects of
                            every kind at random points, decode and trace-mismatch repairs,
                            kills from installs and invalidations, fence.i and sfence.vma,
                            ``TC_DISABLE`` changes, lookups with random TAGE predictions,
                            reads, and resets in mid-traffic with random inputs during reset
                            and every port used in the first cycle after it
``redirect_positions``      dense redirects, required at every position of an open line,
                            before it, on a line completing in the cycle of the repair, and
                            inside a trace block delivered after the open line (kept)
``prio_backpressure``       runs of lookups with ``lk_prio`` that hold the tag port, dense
                            reads, no gaps between groups, so the write queue overflows
``kill_fence_storm``        dense kills aimed at recorded locations, fences and
                            ``TC_DISABLE`` changes
``reset_traffic``           a reset every 300 to 900 cycles
``decode_repair_drop``      the rule that a decode repair at or before the last micro-op of
                            the open line drops it
``queue_strict``            the unit section's queue timing: a line closed before an
                            exception lane is queued in the next cycle, and a killed line
                            frees its place a cycle after the kill
``embedded_calls``          denser calls and many functions starting with a conditional
                            branch: lines across embedded calls, partial hits whose prefix
                            ends before an embedded call, at the branch it leads to and at
                            a later branch, and kills of lines that embed a call
``miss_run``                lookups that come back to one start, so that a line is selected
                            as a partial hit three times in a row and starts a miss run,
                            with lookups of other starts left out during the run and a
                            lookup with ``lk_prio`` that ends it
==========================  ===============================================================

Every run holds the fill unit to the same rules (decode repairs drop the open line, a line
closed before an exception lane is queued in the next cycle, a killed queued line frees its
place a cycle after the kill). The last two runs raise the rate of the events that exercise
those rules. The ``lfe_ram_1rw`` macros and the top-level wiring are not exercised beyond
what the two units use.

Top level
---------

``test-top`` runs the feature programs of the first table below on three seeds with random
rename stalls, random L2 and walk latency and random back-end delays, in Verilator. The back
end, the L2 model, the walker model and the ``TC_DISABLE`` toggles each draw from their own
random stream, seeded from the run's seed. Verilator serves every ``$urandom`` of the modules
from one stream in the order in which it evaluates them, so shared draws gave the coverage
build other stimulus than the plain build on the same seed. ``test-sim2`` runs each of those
programs once, the directed runs, the redirect-bound runs, and one run from a random two-state
start (``loops_random_start``) in the second simulator. The reference model checks the four
invariants of the specification: the delivered correct-path stream equals Spike's committed
stream, no hit returns stale bytes, the history after every named redirect equals the correct
path's, and every redirect yields its first micro-op within the bound.

For the bound, the fills and walks of the first block earn the miss allowance. These are the
fills of its own physical lines and the walks of its own pages, for the target's window and,
when the first instruction straddles into it, the next window. The testbench translates the
target through the program's page tables with the privilege and ``satp`` sent with the
redirect, and it matches fills by line address on the AR channel and walks by VPN on the walker
port. A matching fill or walk that is still open when the first micro-op transfers counts with
the latency it has reached, because the I-cache forwards the first beat of a fill before the
last one arrives.

Requests of the squashed path that are held at the redirect add the terms of the
specification's "Requests held across the redirect", and only when they are for other pages and
lines. The testbench samples them at the redirect edge, after that edge's own handshakes:

* A walk valid on the walker port, or accepted and not yet answered, adds the cycles to its
  response.
* A read with ``ARVALID`` high adds the cycles to its ``ARREADY``.
* When four reads are in flight, none of them for a line of the first block, the cycles to the
  first last beat among them are added, plus 3. A read is in flight from its first ``ARVALID``
  cycle up to and including its last beat.

The 4 cycles of a kill or clear between a trace line's selection and its read are allowed when
an invalidation, fence.i or sfence.vma, or a ``CTRL`` write that turns ``TC_DISABLE`` from 0 to
1, is accepted at the redirect edge or later and before the edge at which the first micro-op
transfers. A write of 1 over 1 clears nothing and earns nothing.

A held request that is still open when the first micro-op transfers counts with the cycles it
has reached. A request that becomes valid after the redirect earns nothing, because the front
end makes no new request for a squashed block. Any other delay fails the check. When the first
micro-op is written from the trace cache (``u_obs.trace_wr``), the same sum is checked on a base
of 5 cycles instead of 8, and every run prints how many of its bound checks were trace hits.
Every run also prints cover counts, taken from the ports, of the situations that the directed
runs aim at, and a run can require some of them to be non-zero.

The back end commits an entry once every surviving micro-op of it has retired, no more can
come and its commit delay has passed. When the next entry is committable in the same cycle, it
retires with it through ``s_commit_second``. The random runs do so in half of such cycles,
drawn from the back end's stream (``+commit_two_pct=50``), and the measured runs in every one,
so that every entry commits when it is due. Two commits per cycle, ``PAIR_DISABLE``, the pair
counters and the pair observation points are built in with ``DV_PAIR_CHECK`` in
``dv/dv.mk``. Without it the back end holds ``s_commit_second`` low and commits one entry per
cycle, the testbench sets ``PAIR_DISABLE``, and a run that asks for pairs
(``+pair_enable``, ``+pair_toggle_per_mille`` or ``+pair_redirect``) fails.

==================  ============================================================================
Program or run      Case
==================  ============================================================================
``loops``           biased loops
``switch``          jump tables (indirect jumps)
``recursion``       recursion 48 levels deep, coroutine-style ``jalr`` pairs
``callloop``        calls inside hot loops
``rvc``             mixed compressed code, 32-bit instructions straddling a window, a line and a
                    page
``isa``             the decoded-field table, ``ecall``, ``ebreak`` and illegal encodings
``smc``             self-modifying code with fence.i, a line-straddling patch
``sv39``            Sv39 4 KB, 2 MB and 1 GB pages, two ASIDs, U-mode, faults on either half of
                    a page-straddling instruction, every sfence.vma form
``sv48``            Sv48 with a 512 GB leaf and a page-straddling 4 KB page
``sv48giant``       code in a Sv48 512 GB leaf, two of its 1 GB regions used, then sfence.vma by
                    address (the program of ``sfence_giant``)
``sv39remap``,      a code page remapped between two physical pages, each change followed by
``sv48remap``       sfence.vma by address while a walk for the page is out, in Sv39 and Sv48
                    (the programs of ``sfence_remap`` and ``sfence_remap48``)
``straddle_fault``  a 32-bit instruction straddling a page whose second half faults
``fencei_fill``     fence.i with a fill outstanding
``sfence_walk``     an ASID-specific sfence.vma during a walk
``sfence_giant``    sfence.vma by address after two 1 GB regions of one 512 GB leaf were used
``sfence_remap``    sfence.vma by address, alone or with the ASID, with a walk for that page in
                    flight, while the page is remapped between two code pages (Sv39)
``sfence_remap48``  the same in Sv48, at a page whose four level indexes all differ, so that a
                    compare on the wrong VA bits misses the walk; both runs fail unless an
                    sfence.vma met a walk that it covers and that walk was issued again
``axi_error``       an AXI error response on a demand fill
``inval_race``      invalidations racing fills of the same line
``reset_traffic``   reset of the block and the models with a fill and a walk outstanding, then
                    every input port in the first cycle after reset
``reset_short``     eight resets of one cycle while hot loops hit the trace cache, each right
                    after trace reads in two cycles running, with every transfer input random
                    while ``rst_n`` is low, then every input port in the first cycle after
                    reset, and at least one reset cycle with a trace read
                    (``short_reset_trace_read``)
``measure_*``       the measurement conditions of the specification, with the cycle accounting
                    (``make measure``)
==================  ============================================================================

Directed cases
~~~~~~~~~~~~~~

Seven directed runs drive cases of the design review that need the trace cache, the return
stack with its buffer, or a full FTQ, one drives a case that the random programs found, two the
repair of the return stack at transfers that predecode or the back end found, and two a block
at window offset 30 whose first instruction changes length while the predictors still hold its
old form. Each has a program that runs only in the directed runs (``ras_cold_site`` and
``ras_after_site`` share theirs), their ``_tctoggle`` variants and their runs in the second
simulator, and each fails unless it reached the cover named in the last column, where one is
named.

=======================  ==============  ==========================================  ===========================
Run                      Program         Case and check                              Required cover
=======================  ==============  ==========================================  ===========================
``nt_branch_end``        ``ntbranch``    A not-taken branch ends a window block and  ``nt_end_before_trace``
                                         the open fill line, the next block is
                                         delivered from the trace cache, and the
                                         branch resolves taken. Six cells of one
                                         window each end in a branch taken one
                                         time in eight, replays restart fetch
                                         inside the cells and invalidations kill
                                         single cells. A line that held the taken
                                         path delivers the wrong micro-ops on a
                                         later pass, which the stream compare sees.
``fence_queued``         ``fencequeue``  A completed line waits in the write queue   ``fence_with_queued_line``
                                         when fence.i or sfence.vma is accepted. A
                                         straight run decoded after every fence
                                         fills the queue, a patched function is
                                         called just before its store and fence.i,
                                         and random fences resolve late. The line
                                         must never be written, checked by
                                         ``lfe_obs_tcache`` (no line becomes valid
                                         unless it was taken after the last clear)
                                         and by the stream compare on the patched
                                         code.
``ras_commit_wrap``      ``raswrap``     A call commits and frees its buffer entry,  ``return_past_wrap``
                                         33 to 40 calls follow, then the returns.
                                         Commit comes 1 to 4 cycles after
                                         delivery. The outer return pops a slot
                                         that the chain wrote again, and the return
                                         stack must equal the correct path's after
                                         every redirect (``+require_ras_checks``).
``deep_bound``           ``deeprec``     Recursion 56 deep with a random branch at   ``deep_redirect_bound``
                                         every level, commit 30 to 60 cycles after
                                         delivery and rename always ready. The
                                         redirect bound must hold on every
                                         mispredict, with the return-stack
                                         comparison on.
``ftq_full_taken3``      ``taken3``      Trace lines of three taken transfers each   ``oldest_repair_full_taken3``
                                         (``jal`` hops and a taken branch). Rename
                                         is held 120 cycles in every 200, so the
                                         FTQ fills, and replays then name the
                                         oldest entry. The history must equal the
                                         correct path's after every redirect.
``tc_disable_traffic``   ``chicken``     ``TC_DISABLE`` set and cleared at random    ``tc_disable_hot``
                                         points while a hot loop hits the trace
                                         cache. Every line must be cleared and
                                         fills must stop, checked by
                                         ``lfe_obs_tcache`` and ``lfe_obs_tfill``
                                         (below).
``ret_patch``            ``retpatch``    A return that ends its window and was       none
                                         predicted six times is patched into an
                                         ``addi`` before fence.i, so predecode
                                         finds no transfer where the predictor has
                                         a return, and the block runs on to a
                                         return in the next window. The return
                                         stack must equal the correct path's after
                                         every redirect (``+require_ras_checks``).
``ret_straddle``         ``retjalr``     A ``c.jr ra; c.nop`` at window offset 30,   none
                                         called six times, is patched into a
                                         straddling ``jalr x0, 0(ra)`` before
                                         fence.i, with rename always ready.
                                         Predecode's At at the straddler must
                                         restart into the straddling block, and the
                                         run must finish within the watchdog.
``ras_cold_site``        ``rascold``     Calls, returns and co-routines that         ``cold_window_branch``,
                                         predecode finds, first in window blocks     ``cold_window_at``,
                                         where every site runs once, then in hot     ``cold_window_at_behind``,
                                         loops whose call sites stay cold until      ``cold_window_after``,
                                         round 12, so that trace lines deliver them  ``cold_trace_branch``,
                                         later. The back end replays each such       ``cold_trace_at``,
                                         transfer at its first delivery from either  ``cold_trace_at_behind``,
                                         kind of block, or replays the micro-op      ``cold_trace_after``
                                         behind it, or restarts behind it with a
                                         fence and an After
                                         (``+cold_redirect_pct``). The return
                                         stack must equal the correct path's after
                                         every redirect (``+require_ras_checks``).
``ras_after_site``       ``rascold``     As ``ras_cold_site``, but the replay at     ``cold_window_after_site``,
                                         the transfer becomes an After at the        ``cold_trace_after_site``
                                         transfer itself (``+after_at_site``), with
                                         its kind and resolved direction, and fetch
                                         restarts at the next instruction of the
                                         golden stream. The history and return
                                         stack must equal the correct path's, so
                                         they include the transfer's own action
                                         and, when taken, its history pair.
``smc_straddle``         ``smclength``   A function at window offset 30 holds a      none
                                         16-bit return and a ``c.nop``. After six
                                         calls by ``jal`` the four bytes are
                                         rewritten, with fence.i, into a 32-bit
                                         return that straddles into the next
                                         window, and back, three times each way.
                                         The same is done at offset 30 in the upper
                                         half of a line, where the 32-bit form also
                                         straddles the line, and at a return at
                                         offset 30 of a block that starts at offset
                                         24. Rename is always ready and nothing
                                         interrupts. Every call must be delivered
                                         with the encoding that Spike executed.
``asid_straddle``        ``asidlength``  One Sv39 code page is mapped to two         none
                                         physical pages under ASIDs 1 and 2, with
                                         the same three sites as ``smc_straddle``.
                                         Each site holds a 16-bit return on the
                                         first page and a 32-bit instruction from
                                         the same offset on the second (a return,
                                         or an ``addi`` before a 16-bit return).
                                         S-mode calls every site six times per
                                         round and switches ``satp`` between rounds
                                         with no sfence.vma, because the tables
                                         never change, for seven rounds. Rename is
                                         always ready and nothing interrupts.
=======================  ==============  ==========================================  ===========================

``nt_branch_end`` cannot see the fill unit's open line from the ports, so its cover takes the
nearest situation that is visible: a Branch redirect, taken, at a conditional branch predicted
not taken that is the last micro-op of a window block, whose next block was delivered from the
trace cache before the redirect.

``smc_straddle`` and ``asid_straddle`` have no cover, because the ports do not show which
form of a block the predictors hold. The golden stream holds every call of the rewritten or
remapped sites in the encoding that Spike executed, so a run that passes has delivered each
form after each change.

``ras_cold_site`` cannot see which unit found a transfer either. It takes the first
correct-path delivery of a call, return or co-routine as one that predecode found, and its
first delivery from a trace block as a site that is cold in a hot line, although the BTB may
have learned the site from its first window block by then. A ``jal`` call is never
mispredicted once predecode has found it, so the Branch covers are reached at ``jalr`` calls,
returns and co-routines. The run sends After only behind the transfer, at a non-transfer with
fence.i or sfence.vma, which repairs at the slot after the call. ``ras_after_site`` sends the
After at the transfer itself, as a trap taken behind it or a debug step would. It fills
``s_redirect_xfer`` and ``s_redirect_taken`` as for a Branch of the same instruction, and the
back end then waits until every older micro-op has retired, as for any After.

``lfe_obs_tcache`` and ``lfe_obs_tfill`` are bound into the trace cache and the fill unit and
read only the ports of *Larawag-IFU microarchitecture*, sections "lfe_tcache" and "lfe_tfill".
They assert in every top-level run that:

* ``fill_event`` is high only when a line was taken (``wr_valid`` and ``wr_ready``) after the
  last cycle with ``fence_clear`` or ``tc_disable``;
* ``fill_event`` stays low from the second cycle of ``tc_disable`` on;
* a read (``rd_valid``) in a cycle with ``tc_disable`` gives no ``rd_ok``;
* a read with ``rd_ok`` names a line whose ``chg_vec`` bit was set since the last such clear,
  so that no line from before a clear is read;
* ``wr_valid`` is low once ``tc_disable`` has been high for three cycles.

Redirect-bound runs
~~~~~~~~~~~~~~~~~~~

Three runs of ``test-top`` drive the bound where a clear and the squashed path's fills meet the
restarted block. All run ``coldloops``, whose 384 short loops of three or four rounds, each
followed by straight code, take 96 KB, more than the I-cache holds, so every pass misses and
prefetches, while the loop tops hit in the trace cache from their second round on. Rename is
always ready and the AXI read port always accepts. They have no ``_tctoggle`` or ``_pairoff``
variants, because their register writes and beats are placed at fixed edges after a redirect.

========================  =============  ============================================  ==============================
Run                       Program        Case and check                                Required cover
========================  =============  ============================================  ==============================
``tc_clear_install``      ``coldloops``  A loop branch predicted to fall out a round   ``tc_clear_meets_install``
                                         early sends fetch into the cold code behind
                                         it, and the Branch redirect goes back to the
                                         loop top, a trace block start. Writes
                                         setting ``TC_DISABLE`` and clearing it are
                                         accepted 2 and 6 cycles after the redirect
                                         (``+tc_pulse_set``, ``+tc_pulse_clear``),
                                         and the L2 model holds the beats of every
                                         fill in flight until 6 cycles after it
                                         (``+tc_pulse_beats``), so that their
                                         installs come as fetch restarts the block.
                                         The bound is 12 cycles.
``tc_clear_three_fills``  ``coldloops``  The redirects and writes of
                                         ``tc_clear_install``, with an L2 latency of
                                         20 to 40 cycles, so that three fills of the
                                         squashed path are often in flight at the
                                         redirect. The L2 model drives their last
                                         beats at edges in a row, the first drawn
                                         from 7 to 9 cycles after the redirect
                                         (``+tc_pulse_row_min``,
                                         ``+tc_pulse_row_max``), and their first
                                         beats before that, so that three installs
                                         in a row meet the restart. The bound is 12
                                         cycles.
``fence_four_reads``      ``coldloops``  Random fence.i at non-transfers wait until    ``redirect_four_reads_out``
                                         three reads are in flight
                                         (``+fencei_on_reads=3``), so that the fetch
                                         behind the fence takes the fourth buffer
                                         after the I-cache is cleared. When the After
                                         redirect finds four reads in flight, the L2
                                         model gives the first last beat among them 4
                                         cycles after it and holds the others behind
                                         it (``+fence_beat_at=4``). The bound adds
                                         the cycles to that beat plus 3, and the
                                         first block's own miss.
========================  =============  ============================================  ==============================

``tc_clear_meets_install`` rises when the first micro-op of a redirect with such a pulse was
waited for while a fill of another line got its last beat after the clearing write and before
that micro-op, with nothing else in the bound but the 8 cycles and the clear's 4.
``tc_clear_meets_three_fills`` rises in the same case when three such fills got their last beats
at three edges in a row, and ``s_fencei_ready`` was low at three edges in a row after the
clearing write and up to the first micro-op. Only an install takes ``s_fencei_ready`` low, so
the installs are seen at the port. ``redirect_four_reads_out`` rises when four reads, none for
a line of the first block, were in flight at a redirect and a read of a first-block line became
valid after it, so that the first block missed. The covers count only redirects whose bound was
checked.

The ``tc_ring_fills`` runs drive the case in which an install is due while the first block's
trace line is read. Their program ``setring`` is a ring of six short blocks at
``0x80403040``, ``0x80407040``, ``0x8040b040``, ``0x8040f040``, ``0x80413040`` and
``0x80417040``. The blocks lie 16 KB apart in one set of the 4-way I-cache, and each ends in a
jump to the next, so every fill of the ring replaces a line of it and kills the trace lines built
from that line. The ring runs 1,000 times. Rename is always ready, and the run has no
invalidation, fence or register write after the first cycles. Every seed is a run of its own.

========================  =============  ============================================  ==============================
Run                       Program        Case and check                                Required cover
========================  =============  ============================================  ==============================
``tc_ring_fills_s1``,     ``setring``    An At redirect (interrupt or replay) comes    ``fill_meets_trace_read``
``tc_ring_fills_s2``,                    at random at half of the micro-ops at slot 0
``tc_ring_fills_s3``                     (``+interrupt_per_mille=500``,
                                         ``+interrupt_first_slot``), so that its
                                         target often starts a trace line built
                                         moments before. At every redirect the L2
                                         model drives the last beats of the fills in
                                         flight at distinct edges 2 to 4 cycles after
                                         it, all ``OKAY`` (``+redirect_beat_min=2``,
                                         ``+redirect_beat_max=4``). An install then
                                         falls due in the cycle of the first block's
                                         trace read, which it must not kill. The
                                         bound is 8 cycles, and 5 when the first
                                         micro-op is written from the trace cache.
========================  =============  ============================================  ==============================

``fill_meets_trace_read`` rises when a redirect's first micro-op was written from the trace
cache with nothing in its bound but the base, and a fill of another line in the set of the first
block's line got an ``OKAY`` last beat 2 cycles after the redirect, so that its install fell due
in the cycle of the trace read.

Trace-cache runs
----------------

``test-trace`` runs the list ``DV_TRACE_RUNS``, which joins ``test-top`` when the trace cache
lands (``DV_TRACE_IN_TOP``). Every run has the usual checks. A trace line built from the wrong path or a partly
right line shows in the stream and history compare, a line that outlives an invalidation or
fence.i in the fresh-line check (its bytes come back without a new fill), a line built under
an old translation in the fresh-translation check, and a slow first prediction in the redirect
bound. On the design without a trace cache these runs pass.

The trace cache's timing cannot be forced from the ports, so each run gets as close as the
models' knobs allow and requires a cover that shows the situation, or its nearest precondition
visible at the ports, was reached. A redirect that meets a line end only approximates a fill
completing, because the fill unit takes its micro-ops where they enter the micro-op queue. A
way rewrite, a name mismatch and a tag write are not visible at the ports at all, so their
covers show only that aliasing lines and redirects were close together.

====================  =============  ======================================  ==========================
Run                   Program        What it drives                          Required cover
====================  =============  ======================================  ==========================
``tc_partial``        ``tcbranch``   three conditional branches in one       a Branch redirect at the
                                     window and trace line, the second       second or later branch of
                                     random, so a line is partly right       its FTQ entry
``tc_redirect_fill``  ``tcbranch``   every redirect waits for a held group   a redirect in the cycle of
                                     with a call or ``jalr`` and goes out    such a transfer
                                     with it
``tc_fencei_fill``    ``tcbranch``   random fence.i held until a fill is in  fence.i with a fill in
                                     flight, dense invalidations of hot      flight after a line was
                                     lines to keep fills going               delivered twice
``tc_inval_smc``      ``tcsmc``      a store into the line of a running      an invalidation of a line
                                     spin loop, fence.i later, and dense     delivered twice, the last
                                     invalidations of hot lines              time at most 16 cycles
                                                                             before
``tc_inval_remote``   ``tcremote``   the same store handed to the L2 model   a patch, and the same
                                     as another core's write, with no        invalidation cover
                                     fence.i
``tc_sfence_f0``      ``sv39``       dense random sfence.vma, each held      an AR within 4 cycles of
                                     until a fill is in flight, and          an accepted sfence.vma
                                     invalidations of hot lines, so that
                                     fetch misses around each sfence.vma
``tc_way_rewrite``    ``tcalias``    sixteen callees at one 4 KB page        block starts sharing their
                                     offset, rename held 80 cycles in every  page offset within 16
                                     200 to fill the FTQ                     blocks
``tc_tag_first``      ``tcbranch``   random replays of 4 % of the            a redirect 1 to 4 cycles
                                     micro-ops, between short lines          after a line end
``tc_name_mismatch``  ``tcalias``    the aliasing callees, rename held 100   aliasing starts, and
                                     cycles in every 150, dense              invalidations of lines
                                     invalidations of hot lines              being delivered
``tc_callloop``       ``tccall``     hot loops that call leaf functions      return-stack checks, and
                                     with ``jal ra``: the return in the      the P1 override limit of
                                     call's own line, in the next line, a    the hot phase
                                     chain two deep in one line, two calls
                                     in one line, with random fences off
``tc_ras_recursion``  ``recursion``  the random back end                     return-stack checks
``tc_ras_callloop``   ``callloop``   the random back end                     return-stack checks
====================  =============  ======================================  ==========================

In ``tc_inval_remote`` Spike runs the program's own store without fence.i and fetches the new
bytes at once. The testbench applies that store through the L2 model (image written, then the
line invalidated) and restarts fetch after the store with an After redirect once the
invalidation is accepted. The redirect is the testbench's way of ordering the patch against
Spike's stream, and the invalidation alone must make the new bytes reach the micro-ops.

The return-stack runs fail unless the return-stack comparison of ``DV_RAS_CHECK`` is built in
and ran at least once (``+require_ras_checks``). The three call-heavy runs also have a
``_tcoff`` variant with ``TC_DISABLE`` set throughout, so that the comparison runs with the trace
cache on, off and toggled.

``tccall`` runs its four loops eight times each as a warm-up, then 200 times each between two
markers, ``csrwi mscratch, 1`` and ``csrwi mscratch, 0``. The hot phase lasts while the correct
path is between the markers. After the warm-up the micro-BTB holds every block of the loops, so
P0 and P1 agree in steady state. A start may still override once for each of the two paths that
the trace cache keeps, and once after each back-end redirect, whose repair can leave a block of
the wrong path in the micro-BTB. The limit on the ``override`` events of ``u_obs`` in the hot
phase is therefore twice the number of distinct block starts delivered on the correct path, plus
the back-end redirects of the hot phase. Every ``TC_DISABLE`` change clears the trace cache, so
the starts are counted again after it and the limit grows by twice the starts counted before it.

Every directed run, the ones above and those of ``test-top``, also has a ``_tctoggle`` variant
in ``DV_TRACE_RUNS`` that writes ``CTRL`` at random points (``+tc_toggle_per_mille=5``) and
fails unless ``TC_DISABLE`` was set at least once. It expects the last value written when
``CTRL`` is read at the end.

Pair runs
---------

``test-pair`` runs the list ``DV_PAIR_RUNS``, which joins ``test-top`` with ``DV_PAIR_CHECK``.
Every run writes ``CTRL`` after reset, in the first cycle when it sets ``TC_DISABLE`` and
otherwise right behind the ``HART_ID`` read of the first cycle, so that no run depends on the
reset value of ``PAIR_DISABLE``. With the pair checks built in, that write clears
``PAIR_DISABLE``, so every other top-level run predicts pairs where the trace lines allow, under
the redirect bound (5 and 8 cycles), history and stream checks. The pair runs add three kinds of
run:

* ``<run>_pairoff`` for every directed run of ``test-top``, every trace-cache run and every
  kernel short form, with ``PAIR_DISABLE`` set by that write (``+pair_disable``), so that the
  run predicts one block per cycle, and ``PAIRS`` and ``P1B_OVERRIDES`` must read 0 at its end.
* ``<run>_pairtoggle`` for ``ftq_full_taken3``, ``tc_disable_traffic``, ``tc_partial``,
  ``tc_callloop``, ``ftq_full_pairs`` and the short forms of ``list`` and ``interp``. It writes
  ``CTRL`` at random points (``+pair_toggle_per_mille=5``, from a random stream of its own,
  starting with pairs on) and
  fails unless ``PAIR_DISABLE`` was set at least once. The bit must never change the
  correct-path stream, which the stream compare checks, and ``CTRL`` must read back the last
  value written.
* ``ftq_full_pairs``, below, with pairs on.

===================  ============  ============================================  ==========================
Run                  Program       What it drives                                Required cover
===================  ============  ============================================  ==========================
``ftq_full_pairs``   ``pairloop``  A loop of two trace lines of eight micro-ops  ``pair_issued``,
                                   with no call or return, so they pair on       ``two_trace_blocks``,
                                   every pass, then a loop whose second line     ``full_pair_first``,
                                   holds a branch taken one pass in four.        ``full_pair_second``
                                   Rename is held 120 cycles in every 200, so
                                   the FTQ fills with pairs. After a full FTQ
                                   an At names the older block of the oldest
                                   pair at its first or second micro-op, and
                                   after the next full FTQ the younger block,
                                   in turn. The history and return stack must
                                   equal the correct path's after every
                                   redirect (``+require_ras_checks``).
===================  ============  ============================================  ==========================

The ports do not say which FTQ entries form a pair, so ``ftq_full_pairs`` takes the two blocks
that the trace path writes into the micro-op queue in one cycle (``u_obs.trace_wr`` and
``u_obs.trace_wr2``) as the pair. The pair is the oldest when at most one older entry is left
uncommitted, the last one delivered before the stall, which stays open until a micro-op of the
next entry transfers. ``pair_issued`` counts ``u_obs.pair``.

``test-top`` holds 119 runs without ``DV_PAIR_CHECK`` and 167 with it. The 48 pair runs use
the programs of the trace-cache runs and the short forms. The 45 runs of ``test-trace`` took
2 min 48 s with two jobs on the RTL without pairs, golden streams included, and two short forms
took 11 s, so the pair runs add about three minutes with two jobs to the 5 min 1 s that the
119 runs of ``test-top`` took, testbench build included. On the RTL with pairs, the 167 runs of
``test-top`` with ``DV_PAIR_CHECK`` took 9 min 37 s with two jobs, build included, on a shared
machine.

Random programs
---------------

The other top-level programs were written by hand. To reach control-flow shapes that nobody
wrote, we also run programs drawn by ``dv/scripts/randprog.py``. The generator takes a seed,
uses only Python's standard library, and writes the same RV64GC assembly program for the same
seed. The program is built, run on Spike and checked exactly like a hand-written one, and it
ends with ``TEST_EXIT`` and the ``fail_trap`` stub of ``common.h``. Programs are build products
in ``$(BUILD)/top/prog`` and are not committed.

A program is a main loop and a set of functions in three levels below it. A function calls only
functions of deeper levels, so the call graph has no cycle except one recursive function. Every
loop runs on a counter register of its own level and depth, so every program ends. The generator
keeps a worst-case count of the instructions of every function and sets the trip count of the
main loop so that this count stays near 60,000. The listed seeds run 6,400 to 44,000
instructions on Spike.

Each function body is a sequence of items drawn with these weights:

=====================  ======  ================================================================
Item                   Weight  Code
=====================  ======  ================================================================
straight run           4       1 to 13 ALU, multiply, divide, load, store or FP-move
                               instructions on ``x8`` to ``x15``
conditional            4       a branch forward over a body, with or without an else part, on
                               bits of an xorshift register, on two data registers, or on the
                               loop counter
call                   3       ``jal ra`` to a deeper function
indirect call          2       ``jalr ra`` or ``c.jalr`` through a four-entry table of deeper
                               functions, indexed by the xorshift register
switch                 2       ``jr`` through a table of 2, 4 or 8 cases (``jr t0``, a return
                               by the hint rules, in about one switch in seven)
loop                   2       1 to 8 trips drawn from the xorshift register, body of 1 to 4
                               items
hot loop               1       up to 48 trips of a short body with a periodic branch and a call
                               to a leaf, so that trace lines repeat
line straddle          1       code aligned to 64 bytes, then exactly 62 bytes of instructions,
                               so that the next 32-bit instruction straddles two lines
xorshift step          1       the next value of the register behind every data-dependent
                               choice
recursion              1       20 to 51 levels, past the 32 slots of the return stack and back
=====================  ======  ================================================================

Loops, hot loops and switches are drawn only while the remaining budget of the function allows
them, and loops nest at most two deep in one function. The main loop always makes one recursive
call. A function whose entry is placed 62 bytes before a page end (about one in seven) makes its
first 32-bit instruction straddle two 4 KB pages. Returns are ``ret``, ``c.jr ra`` or
``jalr zero, 0(ra)``. Compressed and 32-bit instructions are mixed at a share drawn for each seed
(30 to 90 % of the straight runs are compressed).

Two features are drawn per seed, each with a probability of one half:

* Self-modifying code. A function of six patch points is called two to six times, then the
  main loop bumps a 32-bit immediate, flips a ``beq`` to ``bne`` and back, changes a
  compressed immediate, rewrites the upper half of a line-straddling ``addi``, turns a
  ``c.nop`` into a ``c.j`` over the next instruction and back, and turns the function's
  ``c.jr ra`` into a ``c.nop`` and back, so that every other pass returns through a later
  ``ret``. It then executes fence.i and calls the function again.
* Paging. The program runs in S-mode under Sv39 with an ASID, with the code in 4 KB pages
  that are not global. One code page at ``0x40000000`` is switched between two physical copies
  of a leaf function that differ in code, and each switch is followed by an sfence.vma whose
  form (all, by address, by ASID, by both) is drawn at run time.

The seeds are listed in ``dv/tests/cases/rand_seeds.txt``, one line each, with the plusargs of
their runs. ``make test-rand``, part of ``make test``, runs every seed as ``rand_<seed>`` with
the trace cache and pairs on, and as ``rand_<seed>_tctoggle`` with ``+tc_toggle_per_mille=5``
and pairs off (``+pair_disable``), with the seed also as the simulator's seed. They are kept out of ``test-top``, so that a planted fault
run against ``test-top`` does not repeat them. A third of the seeds add back-pressure to the
default knobs: rename held at random or in periodic stalls, long or short L2 latency, a slow AR
channel, gaps between R beats, and a slow walker. A run fails unless it checked the redirect
bound at least once, which needs rename ready from a redirect to its first micro-op. Every
random run therefore also gets ``+redirect_ready_pct=25``: after a quarter of the redirects,
drawn from the back end's own stream, rename stays ready until the first micro-op of that
redirect transfers, whatever the seed's plusargs hold. The seed's stalls apply after the other
redirects.

The table gives what each seed drew and the outcome of its two runs. The instruction counts are
those of the golden stream. A seed that fails only in ``rand_<seed>``, with pairs on, is marked
as such, and the README lists it.

====  ==========  ===  ======  =============  ============  ==================
Seed  Compressed  SMC  Paging  Back-pressure  Instructions  Result
====  ==========  ===  ======  =============  ============  ==================
1     50 %        off  off     no             38,097        pass
2     30 %        on   on      no             12,219        pass
3     50 %        off  on      yes            16,406        pass
4     50 %        on   off     no             9,758         pass
5     70 %        off  off     no             11,685        pass
6     30 %        on   on      yes            24,411        pass
7     70 %        off  on      no             19,423        pass
8     50 %        on   on      no             8,434         pass
9     90 %        off  on      yes            20,257        fail, pairs on
10    30 %        on   off     no             10,101        pass
11    90 %        off  off     no             9,705         pass
12    90 %        on   off     yes            15,704        pass
13    70 %        on   off     no             14,154        pass
14    30 %        off  off     no             11,475        pass
15    50 %        on   off     yes            6,629         pass
16    70 %        on   on      no             12,223        pass
17    90 %        off  off     no             11,309        pass
18    50 %        on   on      yes            21,183        pass
19    30 %        off  off     no             16,974        pass
20    50 %        on   off     no             12,319        pass
21    50 %        on   on      yes            17,033        pass
22    50 %        on   off     no             14,255        pass
23    70 %        off  on      no             25,511        pass
24    90 %        off  on      yes            17,532        pass
25    90 %        off  off     no             6,897         pass
26    50 %        off  on      no             24,479        pass
27    90 %        off  off     yes            14,634        pass
28    30 %        off  off     no             17,957        pass
29    30 %        on   off     no             14,236        pass
30    70 %        off  off     yes            44,012        pass
31    30 %        on   off     no             14,098        pass
32    30 %        off  on      no             13,500        pass
33    50 %        off  off     yes            6,848         pass
34    70 %        off  off     no             16,124        pass
35    70 %        off  off     no             10,204        pass
36    70 %        on   on      yes            13,981        pass
37    30 %        off  off     no             8,022         pass
38    90 %        on   off     no             21,835        pass
39    50 %        on   on      yes            15,976        fail, pairs on
40    90 %        off  off     no             30,530        pass
41    90 %        on   off     no             9,202         pass
42    30 %        on   on      yes            12,507        pass
43    30 %        on   off     no             6,484         pass
44    90 %        off  off     no             10,221        pass
45    70 %        on   on      yes            14,666        pass
46    30 %        on   off     no             20,645        pass
47    70 %        on   off     no             19,953        pass
48    70 %        on   off     yes            19,787        pass
49    30 %        on   off     no             11,754        pass
50    90 %        off  on      no             27,446        pass
51    50 %        off  off     yes            21,396        pass
52    70 %        on   off     no             23,218        fail, pairs on
53    50 %        on   off     no             22,529        fail, pairs on
54    50 %        on   on      yes            17,427        fail, pairs on
55    30 %        off  on      no             20,107        pass
56    30 %        on   off     no             24,419        fail, pairs on
57    30 %        on   off     yes            15,536        pass
58    50 %        on   off     no             13,260        pass
59    50 %        on   off     no             9,413         pass
60    70 %        on   on      yes            18,598        fail, pairs on
61    90 %        on   on      no             12,327        pass
62    50 %        on   off     no             9,949         pass
63    90 %        on   off     yes            19,116        pass
64    90 %        on   off     no             11,905        pass
====  ==========  ===  ======  =============  ============  ==================

Seeds 7 and 38 found a return-stack fault, and seed 61 did before each part of the testbench
drew from its own random stream. In seeds 7 and 61 the predictor still held a return at an
address whose instruction was no longer a return (seed 7 switches the page at ``0x40000000`` to
the copy without it, seed 61 patches it to ``c.nop``), and seed 38, which patches a return to
``c.nop`` as well, showed the same signature. The decode redirect that corrected the block
left the return's record in the FTQ entry, and a repair that ended the entry at that record
(the decode redirect itself in seed 7, a later At in seed 61) applied the pop of a return that
was never executed. The FTQ now drops such records at the decode redirect, and ``ret_patch``
repeats the case in a directed run.

With rename held ready after a share of the redirects, every random run checks the redirect
bound, from 28 to 447 times, and the toggled run of seed 3 passes. Before the terms for
requests held across the redirect, 22 random runs, ``straddle_fault``,
``straddle_fault_tctoggle`` and ``p_straddle_fault`` missed the bound, because a walk of
another page was still outstanding, wrong-path fills held all four fill buffers, or a read of
another line held the AR channel. With those terms, and with the front end freeing fill
buffers not yet valid on AR at a redirect, all 25 pass.

Cover points
------------

Every corner case of the specification and every row of the design review has a functional
cover point, a concurrent ``cover property`` named ``cov_<name>``, so that Verilator's coverage
data holds it. The points taken from the ports and ``u_obs`` are in ``dv/tb/lfe_tb_cover.sv``.
Those that need the fill unit or the trace cache are in ``lfe_obs_tfill`` and
``lfe_obs_tcache``, bound into those units. A point marked *model* rises when the back-end
model or the checker finds the situation, because only the golden stream tells it apart.

===========  ===================================  ================================================  ==============================
Case or row  Cover                                Situation                                         Hit by
===========  ===================================  ================================================  ==============================
corner       ``cov_straddle_upper_fault``         a micro-op with a fetch fault on its upper half   ``straddle_fault``,
                                                  (``exc_upper``) transfers                         ``sfence_walk``, ``sv39``
corner       ``cov_partial_second_branch``        *model*, Branch redirect at the second            ``nt_branch_end``,
                                                  conditional branch of a block delivered as a      ``straddle_fault``,
                                                  partial trace hit                                 ``callloop``
corner       ``cov_redirect_fill_complete``       ``be_flush`` at the fill unit in the cycle that   ``inval_race``,
                                                  scans a fit group holding a ``jalr`` kind,        ``deep_bound``, ``callloop``
                                                  which completes the open line
corner       ``cov_fencei_during_fill``           fence.i accepted with an AXI read in flight       ``fencei_fill``,
                                                                                                    ``tc_fencei_fill``
corner       ``cov_asid_sfence_during_walk``      sfence.vma with an ASID accepted while a walk     ``sfence_walk``,
                                                  is requested or in flight                         ``reset_traffic``
1            ``cov_nt_end_before_trace``          *model*, the case of ``nt_branch_end`` (above)    ``nt_branch_end``,
                                                                                                    ``axi_error``, ``loops``
2            ``cov_unseen_taken_branch``          *model*, Branch redirect, taken, at a PC          every feature program
                                                  delivered once on the correct path
3            ``cov_return_past_wrap``             *model*, Branch redirect at a return whose        ``ras_commit_wrap``,
                                                  correct-path stack top was written again by a     ``deep_bound``,
                                                  deeper chain                                      ``recursion``
4            ``cov_trace_embedded_call``          *model*, a trace block delivers a micro-op after  ``tc_callloop``,
                                                  a call inside it                                  ``suite_*``
5            ``cov_kill_meets_group``             an I-cache kill in the cycle in which a group     ``inval_race``,
                                                  from the killed location reaches the fill unit    ``tc_inval_smc``,
                                                                                                    ``tc_name_mismatch``
6            ``cov_fence_with_queued_line``       fence.i or sfence.vma accepted while a line       ``fence_queued``,
                                                                                                    ``tc_fencei_fill``, ``smc``
                                                  offered and not taken in the cycle before waits
                                                  in the write queue
7            ``cov_oldest_repair_full_taken3``    *model*, a redirect names the oldest              ``ftq_full_taken3``,
                                                  uncommitted entry after the FTQ was full and a    ``tc_inval_smc``
                                                  block with three taken transfers was delivered
8            ``cov_reset_with_fill_and_walk``     reset asserted with an AXI read and a walk in     ``reset_traffic``
                                                  flight
9            ``cov_trace_hit_redirect_bound``     *model*, a redirect whose first micro-op came     every feature program
                                                  from the trace cache within 5 cycles
10           ``cov_deep_redirect_bound``          *model*, redirect bound checked with 16 or more   ``deep_bound``,
                                                  older entries held and a correct-path stack       ``recursion``
                                                  depth of 32 or more
R1           ``cov_sfence_in_f0``                 sfence.vma accepted in the cycle in which fetch   ``nt_branch_end``,
                                                  takes an FTQ entry (``u_obs.block_taken``)        ``fencei_fill``, ``loops``
R2           ``cov_name_restart_without_clear``   a name-mismatch restart with no invalidation,     ``inval_race``,
                                                  fence or ``TC_DISABLE`` write in the 16 cycles    ``tc_inval_smc``,
                                                  before, so from a rewrite                         ``callloop``
R3           ``cov_window_straddle``              a 32-bit micro-op at window offset 30 transfers   every feature program
R4           ``cov_straddle_upper_fault``         as the first corner case                          ``straddle_fault``
R5           ``cov_giant_sfence``                 sfence.vma by address after a 512 GB leaf was     ``sfence_giant``, ``sv48``
                                                  installed
R6           ``cov_prio_lookup_during_write``     a trace lookup with ``lk_prio`` while a line is   every feature program
                                                  being written (``wr_ready`` low)
11           ``cov_embedded_call_no_exit``        *model*, a trace block with a call inside it      ``suite_*``
                                                  that ends without an exit transfer
12           ``cov_return_to_own_push``           *model*, a trace block whose return follows a     ``tc_callloop``
                                                  call inside the same block
13           none                                 the row is about how the targets are judged, not
                                                  a situation in the design
14           none                                 the same, the kernels' own branch bounds
planned      ``cov_tc_disable_hot``               *model*, ``TC_DISABLE`` written with a trace hit  ``tc_disable_traffic``,
                                                  in the 16 cycles before                           every ``_tctoggle`` run
planned      ``cov_cold_window_branch``           *model*, Branch redirect at a call, return or     ``ras_cold_site``
                                                  co-routine on its first correct-path delivery,
                                                  in a window block
planned      ``cov_cold_window_at``               *model*, At redirect at such a transfer           ``ras_cold_site``
planned      ``cov_cold_window_at_behind``        *model*, At redirect at the micro-op after such   ``ras_cold_site``
                                                  a transfer
planned      ``cov_cold_window_after``            *model*, After redirect with a fence at the       ``ras_cold_site``
                                                  non-transfer after such a transfer
planned      ``cov_cold_trace_branch``            *model*, as ``cov_cold_window_branch``, on the    ``ras_cold_site``
                                                  transfer's first delivery from a trace block
planned      ``cov_cold_trace_at``                *model*, as ``cov_cold_window_at``, from a trace  ``ras_cold_site``
                                                  block
planned      ``cov_cold_trace_at_behind``         *model*, as ``cov_cold_window_at_behind``, from   ``ras_cold_site``
                                                  a trace block
planned      ``cov_cold_trace_after``             *model*, as ``cov_cold_window_after``, from a     ``ras_cold_site``
                                                  trace block
planned      ``cov_cold_window_after_site``       *model*, After redirect at a call, return or      ``ras_after_site``
                                                  co-routine on its first correct-path delivery,
                                                  in a window block
planned      ``cov_cold_trace_after_site``        *model*, as ``cov_cold_window_after_site``, from  ``ras_after_site``
                                                  a trace block
15, 16       ``cov_two_commits``                  *model*, two entries retire in one cycle          every run with pairs
17           ``cov_two_trace_blocks``             two trace blocks enter the micro-op queue in one  ``ftq_full_pairs``
                                                  cycle (``u_obs.trace_wr2``)
18           ``cov_p1b_override``                 P1B overrides the second block of a pair          ``ftq_full_pairs``
                                                  (``u_obs.p1b_override``)
19           none                                 the nested calls across a pair are driven in the
                                                  predictor testbench
pairs        ``cov_full_pair_first``              *model*, an At names the older block of the       ``ftq_full_pairs``
                                                  oldest pair after the FTQ was full
pairs        ``cov_full_pair_second``             *model*, the same for the younger block           ``ftq_full_pairs``
bound        ``cov_tc_clear_meets_install``       *model*, the cover of ``tc_clear_install``        ``tc_clear_install``
bound        ``cov_tc_clear_meets_three_fills``   *model*, the cover of ``tc_clear_three_fills``    ``tc_clear_three_fills``
bound        ``cov_redirect_four_reads_out``      *model*, the cover of ``fence_four_reads``        ``fence_four_reads``
bound        ``cov_fill_meets_trace_read``        *model*, the cover of ``tc_ring_fills``           ``tc_ring_fills_s1``,
                                                                                                    ``_s2``, ``_s3``
===========  ===================================  ================================================  ==============================

The pair covers stay at zero without ``DV_PAIR_CHECK``. Their rows come from the cover counts
that one ``test-top`` pass with ``DV_PAIR_CHECK`` printed on the plain build, not from a
coverage build, and the README lists them as known issues while the switch is off.

The runs named are those of ``test-top`` whose coverage data held the point, from one pass of
every ``test-top`` run on a build with ``--coverage-user``. Rows 5 and 6 come from a second
pass of nine runs, after their covers had been corrected (a fill-unit group that meets its
kill is already unfit, and a line is never offered in the cycle that clears it). The rows of
the cold-site covers come from the cover counts that ``ras_cold_site``, ``ras_after_site`` and
their ``_tctoggle`` variants print on the plain build, not from a coverage build, and so does the
row of ``cov_tc_clear_meets_three_fills``, from the count that ``tc_clear_three_fills`` prints,
and the row of ``cov_fill_meets_trace_read``, from the counts that the ``tc_ring_fills`` runs
print.
A model point counts what the
testbench can tell from the ports. ``cov_nt_end_before_trace`` cannot see whether the fill
unit's line was open, and ``cov_redirect_fill_complete`` takes a group holding a ``jalr`` kind
for one that completes the line, so it misses lines that end at eight micro-ops or three
transfers and counts groups that arrive with no line open.

Integer kernel suite
--------------------

The bandwidth targets are judged on ten C programs, one of each kind a core team measures
(``dv/tests/cases/kernel_*.c``). Each kernel takes its input size from the define
``INPUT_SIZE``, draws its data from an xorshift64 generator whose seed is written in its source,
and checks its own result. A kernel that goes wrong ends with a non-zero ``tohost`` code, and
Spike then fails the golden-stream build.

The full form is measured by ``make measure`` over the whole run (``measure_<kernel>`` with
pairs on, cleared at the start by ``+pair_enable`` in the measurement plusargs, ``measure_<kernel>_tcoff``, seed 1, the measurement conditions of the specification).
The short form is the same code with a smaller ``INPUT_SIZE``. It runs in ``test-top`` under the
full golden-stream check at seed 1 with the default knobs (``suite_<kernel>``), and again with
``TC_DISABLE`` toggled at random points (``suite_<kernel>_tctoggle``). The pair runs add
``suite_<kernel>_pairoff`` and, for ``list`` and ``interp``, ``suite_<kernel>_pairtoggle``. With
``DV_PAIR_CHECK``, ``make measure`` also runs the full form with ``PAIR_DISABLE`` set from the
start (``measure_<kernel>_pairoff``) for the pairs-off figure. The rules are in ``dv/suite.mk``,
and ``make test-suite`` and ``make measure-suite`` run the suite alone.

The kernels are built with ``riscv64-unknown-elf-gcc (14.2.0+19) 14.2.0`` (Debian's
``gcc-riscv64-unknown-elf``) at ``-O2 -march=rv64gc -mabi=lp64d -mcmodel=medany -ffreestanding
-nostdlib -nostartfiles``, linked with libgcc, ``kernel_start.S`` and
``kernel_link.ld``. The start-up file sets the stack, calls ``main`` and writes its result to
``tohost``, and it holds the ``memcpy`` and ``memset`` that the compiler may call. Instructions
are counted in the golden stream, from the entry to the ``tohost`` store.

===========  ===========================================  ======================  ==================  ========  ===============
Kernel       What it does                                 Input (full form)       Seed                Full      Short
===========  ===========================================  ======================  ==================  ========  ===============
``list``     sorted singly linked list of records: 60 %   640 keys and nodes,     0x5DEECE66D         900,690   27,222 (96)
             lookups that update the record found, 20 %   1,280 operations after
             inserts, 20 % deletes                        320 random inserts
``matmul``   product of two int16 matrices into int32 by  44 x 44, entries        0x2545F4914F6CDD1D  700,464   30,127 (14)
             the i-j-k loop, two rows checked again       uniform in -128..127
``lexer``    tokenizer of source-like text through a      16,384 bytes, lines up  0x9E3779B97F4A7C15  653,766   31,232 (768)
             256-entry character-class table and a        to 72 columns
             switch on six states
``crc``      bitwise reflected CRC-32 (0xEDB88320) of     10,240 random bytes     0xD1B54A32D192ED03  717,727   28,617 (400)
             frames of 64 to 1,518 bytes, checked
             against the standard check value
``sort``     quicksort with median of three and           5,000 random 32-bit     0xA0761D6478BD642F  603,685   36,527 (400)
             insertion sort below 16 elements             keys
``strings``  parser of a key = value configuration file   800 lines, 24 known     0xBF58476D1CE4E5B9  735,827   37,372 (30)
             with comments and blank lines, on byte-loop  keys
             strlen, strcmp, strchr, strcpy, memcpy,
             memset and memcmp
``hash``     word count in a 2,048-slot open-addressing   3,200 words drawn with  0x94D049BB133111EB  951,811   35,656 (120)
             table with FNV-1a hashes, then a lookup of   power-law ranks from
             every vocabulary word                        800 random words
``interp``   stack bytecode interpreter, 21 opcodes       24 inputs uniform in    0xFF51AFD7ED558CCD  897,807   35,356 (1)
             dispatched through a jump table, running     1..100,000
             Collatz step counts and peaks
``tree``     unbalanced binary search tree: recursive     2,000 keys below 2^20,  0xC2B2AE3D27D4EB4F  836,613   31,206 (120)
             insert, find, height, size, range sums,      1,000 finds, a range
             in-order check and mirror                    sum every 32
``bits``     three population counts, bit reversal,       1,200 words of mixed    0x8CB92BA72F3D8DD7  804,872   27,319 (40)
             zero scans, parity, Gray decoding and next   density (plain, ANDed,
             power of two, cross-checked                  ORed, shifted)
===========  ===========================================  ======================  ==================  ========  ===============

The last two columns give the instructions of the full and of the short form, with the short
form's ``INPUT_SIZE`` in parentheses. A kernel is never changed or dropped to raise a figure.
Every change to a kernel after this table was first committed is listed here with its reason.

* ``-mno-relax`` was dropped from the flags, which removes one instruction from every call
  (31,507 in tree, 4,001 in hash, fewer elsewhere). It had been copied from the assembly tests
  and kept every call as an ``auipc`` and ``jalr`` pair, which the front end must treat as an
  indirect call. A normal link relaxes such a call to ``jal``, and the flags fixed for the suite
  are ``-O2 -march=rv64gc -mabi=lp64d``. The change was made before any measurement of the RTL,
  but after the branch bounds below had first been worked out with the old flags. Those gave
  the same kernels at risk.

What each kernel's branches allow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some kernels cannot reach the targets whatever the front end does, because their own branches
cannot be predicted well enough. We work this out from the full form's Spike commit log with
``dv/scripts/kernel_bound.py`` (``make suite-bound``). The method below was fixed before the
script was first run on the suite and is never changed to move a figure. One instruction is one
micro-op.

* ``r`` is the delivery rate with the trace cache. The committed stream is cut into trace lines
  by the specification's end rules, and one line is taken per cycle. A line ends after its
  eighth micro-op, after its third transfer (a conditional branch in either direction, a
  ``jal`` or a direct call) and after any ``jalr`` kind. It is closed before a micro-op that
  would bring in a fourth 64-byte source line. Direct calls and jumps are embedded.
* ``m`` is the mispredictions per 1,000 micro-ops of a predictor model without capacity limits
  or aliasing, meant to be stronger than the block's own predictors, so that ``m`` is a lower
  estimate. The history is a list of events: the PC and outcome of every conditional branch
  and the target of every taken jump, call, ``jalr`` and return.

  - Conditional branches use a bimodal table and tagged tables on the newest 4, 8, 16, 32, 64,
    128 and 256 events, with exact keys and 3-bit counters. The longest table holding the
    branch provides the prediction, or the next longest when the provider's counter is weak. A
    misprediction allocates an entry in every longer table.
  - Indirect jumps and calls (``jalr`` kinds other than returns) use the last target seen for
    the PC with each of the newest 0, 4, 8, 16, 32 and 64 events. The longest entry that was
    right on its last use provides, else the longest entry.
  - Returns are predicted by a perfect return stack, and direct targets are taken as known.

* ``c`` is the cold-start share, 20 cycles for every distinct 64-byte code line fetched, per
  1,000 micro-ops. The kernels run in M-mode without translation, so no walk is counted.

With these, 1,000 micro-ops take at least ``T = 1000 / r + 15 m + c`` cycles with the trace
cache (10 to resolve, 5 to the first trace micro-op). The bound on micro-ops per cycle is
``1000 / T``. A kernel whose bound is under 4.5 is listed as a known risk in the README
(``risk-<kernel>``).

The log gives no bound on the ratio over chicken-bit mode. A ratio needs an upper limit on the
cycles in chicken-bit mode, and nothing in the log limits how slow that mode may be, so the
quotient of two lower estimates bounds neither side. Once a ``_tcoff`` run has been measured,
the ratio can be at most ``1000 / T`` over that run's micro-ops per cycle, and the measurement
summary prints this figure. It holds only for that chicken-bit figure.

The table gives the suite's figures. Branches are counted per 1,000 micro-ops, and returns are
not mispredicted in the model, so ``m`` is the sum of its two columns.

===========  ============  ======  ========  =====  ==========  ==========  ====  =====  =====
Kernel       Instructions  Cond.   Indirect  r      m (cond.)   m (ind.)    c     T      Bound
===========  ============  ======  ========  =====  ==========  ==========  ====  =====  =====
``list``     900,690       430.1   0.0       6.73   3.62        0.00        0.22  203.2  4.92
``matmul``   700,464       138.7   0.0       8.00   0.11        0.00        0.26  126.8  7.88
``lexer``    653,766       117.2   6.6       7.54   20.16       4.65        0.86  505.7  1.98
``crc``      717,727       142.8   0.0       8.00   0.04        0.00        0.20  125.9  7.94
``sort``     603,685       189.9   0.0       7.69   43.80       0.00        0.33  787.3  1.27
``strings``  735,827       234.7   0.0       7.64   18.99       0.00        0.63  416.3  2.40
``hash``     951,811       200.0   0.0       7.70   11.34       0.00        0.36  300.4  3.33
``interp``   897,807       75.2    63.7      6.56   1.96        0.08        0.78  183.9  5.44
``tree``     836,613       194.2   0.0       6.63   35.88       0.00        1.36  690.4  1.45
``bits``     804,872       179.6   0.0       7.79   5.87        0.00        0.45  216.9  4.61
===========  ============  ======  ========  =====  ==========  ==========  ====  =====  =====

Five kernels are at risk: ``lexer``, ``sort``, ``strings``, ``hash`` and ``tree``. In ``lexer``,
``sort``, ``strings`` and ``tree`` the model's mispredictions alone cost more than the 222 cycles
per 1,000 micro-ops that 4.5 allows. In ``hash`` they leave 52 cycles for delivery, where 130 are
needed. ``bits`` clears 4.5 by 0.11.

Return-stack and counter checks
-------------------------------

Three checks of the testbench are switched in ``dv/dv.mk`` (``DV_RAS_CHECK``,
``DV_COUNTER_CHECK`` and ``DV_PAIR_CHECK``). The first two are on in every top-level run, and
the third is on once the RTL has pairs.

``DV_RAS_CHECK`` compares ``u_obs.ras_top`` and ``u_obs.ras_depth`` in the cycle of
``hist_check`` with the correct path's return stack after every instruction that retires
before the redirect point, and after the named instruction itself for Branch and After. The
model is a 32-entry circular stack under a depth count from 0 to 63. A push writes slot
``depth mod 32`` and then raises the depth unless it is 63. A pop lowers the depth unless it is
0. The top is slot ``(depth - 1) mod 32``, or 0 at depth 0. ``CALL`` and ``ICALL`` push,
``RET`` pops, and ``CORET`` pops, then pushes.

``DV_COUNTER_CHECK`` reads every counter at the end of the run, after the fill and walk ports
have gone quiet, and checks it against what the testbench counts from the ports. A count is
taken before the events of the cycle in which its read is accepted.

===================================  ==============================================================
Counter                              Check
===================================  ==============================================================
``CYCLES``                           exact, cycles since the edge that releases reset
``UOPS``                             exact, lanes transferred, voided ones included
``REDIRECTS``                        exact, redirects sampled
``ITLB_MISSES``                      exact, walk handshakes (one more while a request waits)
``IC_MISSES`` + ``PF_ISSUED``        exact, AR handshakes
``UOPQ_EMPTY``                       exact, cycles with ``m_uop_valid[0]`` low
``RENAME_STALLS``                    exact, cycles with ``m_uop_valid[0]`` high and ready low,
                                     and 0 when read at the end of a measured program
``BLOCKS``                           at least the slot-0 micro-ops transferred, and at least the
                                     commits (two for a cycle with ``s_commit_second``); with
                                     pairs, exact, ``block_taken`` and ``block_taken2`` of
                                     ``u_obs``
``TC_HITS``                          at most ``BLOCKS``, 0 when ``TC_DISABLE`` was set throughout;
                                     with pairs, exact, ``trace_hit`` and ``trace_hit2``
``TC_PARTIAL``                       at most ``TC_HITS``, 0 when ``TC_DISABLE`` was set throughout;
                                     with pairs, exact, ``trace_partial`` and ``trace_partial2``
``TC_FILLS``, ``TC_KILLS``           ``TC_KILLS`` at most ``TC_FILLS``, both 0 when ``TC_DISABLE``
                                     was set throughout
``DREDIRECTS``                       at most ``BLOCKS``
``IC_ACCESSES``                      at least ``IC_MISSES``, at most the cycles
``PF_USEFUL``                        at most ``PF_ISSUED``
``ITLB_LK_MISSES``                   at least ``ITLB_MISSES``, at most the cycles
``P1_OVERRIDES``                     at most the cycles
``TC_DROPS``                         read and printed only
``PAIRS``                            exact, cycles with ``u_obs.pair``, 0 when ``PAIR_DISABLE`` or
                                     ``TC_DISABLE`` was set throughout
``P1B_OVERRIDES``                    exact, cycles with ``u_obs.p1b_override``, 0 under the same
                                     rule as ``PAIRS``
``LK_CONFLICTS``                     exact, cycles with ``u_obs.lk_conflict`` or
                                     ``u_obs.train_yield``, at most the cycles
``TC_RD_CONFLICTS``                  exact, cycles with ``u_obs.rd_conflict``, at most the cycles
===================================  ==============================================================

The last four counters are read only with ``DV_PAIR_CHECK``. Two blocks may be taken, and two
trace blocks written, in one cycle, so ``BLOCKS`` and ``TC_HITS`` may grow by two per cycle.

The testbench holds rename for 400 cycles after the program ends and then reads the counters,
so ``RENAME_STALLS`` counts those cycles whenever the micro-op queue holds micro-ops past the
end (417 on ``measure_loops``). A measured run therefore also reads it as soon as the program
ends, before the hold, and requires 0.

Cycle accounting
----------------

``make measure`` assigns every cycle of the measured window (from the first redirect to the last
commit, the cycles of the bandwidth figure) to exactly one cause at the rename interface. The
testbench counts the correct-path micro-ops transferred at each edge, 0 to 8, from its compare
with the golden stream. A cycle that transfers eight is full. Any other cycle goes to the first
cause in the table that holds.

A rename stall holds in its own cycle, and a wrong path from the transfer of a mispredicted
micro-op until its redirect is sampled. Every other cause holds from the cycle of its event up to
and including the next cycle that transfers a correct-path micro-op. A back-end redirect clears
the events of the path that it removes. An override, a refused tag lookup, a held lookup and a
held trace read each cost exactly one bubble, so each accounts for one cycle at most. A P1B
override restarts P0 at most two cycles late, so it accounts for two cycles at most.

========  ===========================  =========  ===============================================
Priority  Cause                        Column     Holds after
========  ===========================  =========  ===============================================
1         rename not ready             rename     ``m_uop_valid[0]`` high, ``m_uop_ready`` low
2         back-end misprediction       backend    a mispredicted micro-op transferred, redirect
          recovery, wrong path                    not yet sampled
3         I-cache and ITLB miss        miss       ``fetch_miss`` or ``itlb_wait``
4         back-end misprediction       backend    a back-end redirect that names an entry
          recovery, refetch
5         decode-redirect recovery     decode     ``decode_redirect``
6         name-mismatch restart        mismatch   ``name_restart``
7         P1 override bubble           override   ``override``
8         tag-port refusal             refusal    ``tag_refused``
9         P1B override                 p1b        ``p1b_override``
10        lookup conflict              lookup     ``lk_conflict``
11        training yield               yield      ``train_yield`` without ``lk_conflict``
12        data-array conflict          data       ``rd_conflict``
13        partial-hit truncation       partial    ``trace_partial`` or ``trace_partial2``
14        FTQ empty or full            ftq        ``ftq_unfetched`` low, or ``ftq_full``
15        short trace block            tshort     in its own cycle, a trace group was written in
                                                  the cycle before
16        short window block           wshort     in its own cycle, a decoded group was written in
                                                  the cycle before
17        I-cache path after a trace   switch     in its own cycle, nothing was written in the
          block                                   cycle before, the newest group was a trace group
                                                  and fetch has taken a block since it
18        I-cache path gap             wgap       in its own cycle, nothing was written in the
                                                  cycle before and the newest group was decoded
19        fetch waiting                wait       any other cycle
========  ===========================  =========  ===============================================

The event names are the signals of ``u_obs`` (*Larawag-IFU interface specification*,
"Observation points"). We put the wrong path first because nothing on it reaches the committed
stream, and misses ahead of the refetch after a redirect so that a miss on the corrected path is
not hidden in the cost of the misprediction. The rename column must stay empty under the
measurement conditions, and the summary fails a run where it does not.

Causes 15 to 19 split the cycles in which the queue is short with no event pending. Rename takes
every micro-op offered under the measurement conditions, so a short queue offers at most the
group written in the cycle before, and we classify the cycle by that write. The queue writes are
``trace_uops`` and ``decode_uops``, and ``block_taken`` shows that fetch has taken a block.

* ``tshort`` and ``wshort`` are cycles that deliver one group of fewer than eight micro-ops.
  The queue takes one window block's group or up to two trace blocks per cycle, so a block that
  ends early (a trace line at its third transfer or a ``jalr`` with no second trace block
  behind it, a window block at its taken exit or window end, or the tail of a window block of
  more than eight) leaves the other lanes empty.
* ``switch`` is a window block on its way through F0 to F3 behind a trace block. It reaches the
  queue at least three cycles after the trace group, and the empty cycles between go here.
* ``wgap`` is a cycle in which the I-cache path wrote nothing after a decoded group. The
  testbench cannot see why, which can be a block held at F0 or F1 or a second request.
* ``wait`` is a cycle in which fetch took no block after a trace group although the FTQ held
  one. The testbench cannot see why here either (queue room, the trace data array or a flush).

A trace block held until older window blocks have drained costs no cycle of its own, because
their groups are written in those cycles. Its cost appears as ``switch`` cycles, because the
window blocks behind it start late.

For each run the testbench also prints these figures over the same window:

* micro-ops per cycle, a histogram of the correct-path micro-ops transferred, 0 to 8;
* mispredictions per thousand committed micro-ops, from the back end's Branch redirects by
  ``s_redirect_xfer``: conditional, indirect (``JALR``, ``ICALL``), return (``RET``, ``CORET``)
  and other;
* micro-ops per block on the trace path (``trace_uops`` over ``trace_hit``) and on the window
  path (``decode_uops`` over ``block_taken`` less ``trace_hit``), wrong-path blocks included;
* the trace hit rate (``trace_hit`` over ``block_taken``) and partial rate (``trace_partial``
  over ``trace_hit``);
* the training updates (``train`` and ``train2``) and the updates dropped by the main BTB and by
  TAGE;
* the pairs issued (``pair``), the P1B overrides, and the cycles with ``lk_conflict``, with
  ``train_yield`` alone, with ``rd_conflict`` and with any of the three.

The specification allows lookup conflicts, data-array conflicts and training yields together
at most 3 % of the cycles of any kernel. We take the cycles of the measured window in which
any of the three events is high, over the window's cycles, with pairs on, and print it beside
the cycles that the accounting gave to the three causes. The summary judges the limit as
``limit-conflicts`` on every measured program and kernel, and fails it without
``DV_PAIR_CHECK``, because the share is then not measured.

The testbench fails the run unless the cycles add up to the window and the correct-path
micro-ops transferred equal those committed. ``+trace_account`` prints the cause of every cycle.

``dv/scripts/summary.py`` prints one table for the integer kernel suite, each kernel against
4.5 micro-ops per cycle and 1.4 times its ``_tcoff`` figure, with its ``_pairoff`` figure
beside them and the suite's totals, and one for the feature programs (``DV_KERNELS``), each
followed by its accounting tables and the table of pairs and conflicts. Both bandwidth targets
are measured with pairs on. A kernel or program without its runs fails, the pairs-off run
counting only with ``DV_PAIR_CHECK``. The bandwidth
targets are judged on the suite, or on the feature programs while no suite run exists.

For the suite it also prints each kernel's mispredictions per thousand micro-ops by kind beside
those of the model predictor of ``make suite-bound`` (`What each kernel's branches allow`_), with
the kernel's bound and the upper limit on its ratio that the bound and its ``_tcoff`` figure
give. ``make measure`` builds the model's figures first, and the summary fails when a kernel has
none. The model never mispredicts a return or a direct transfer.

Prefetch checks
---------------

The L2 model asserts that no line is read twice at once on AR unless the earlier read is
stale. A read is stale when fence.i or an invalidation of its line is accepted while it is in
flight, or up to 32 cycles before its AR handshake, because a fill buffer can be allocated
before its AR goes out. The check is on in every run and did not fire in the directed, trace
and sample random runs on the design without prefetch. Every run prints the number of AR
reads and how many of their lines were later delivered on the correct path.

Proofs
------

``make formal`` runs the proofs below in SymbiYosys, one at a time, each on a copy of its
sources in ``$(BUILD)/formal``. A proof passes only when the tool reports PASS within
``FORMAL_TIMEOUT`` (1,200 seconds, because ``make ci`` runs the proofs beside the tests). A
failed, undecided or stopped proof, or one that does not build, fails the target. Each harness (``formal/<proof>.sv``) drives the unit's inputs within
the rules that the specification gives for them and states every property as an immediate
assertion. The concurrent forms of the FTQ properties are in ``lfe_ftq_chk`` and run in every
simulation that binds it. The fill unit's clear and kill rules are asserted in
``lfe_tfill_chk`` in the same way, and ``lfe_tcache_chk`` asserts that a fetch read succeeds
only while no source recorded by the line's data write has been killed and no clear has come
since that write (``a_read_fresh``).

===================  =================  ========================================  =================
Proof                Unit and size      What it proves                            Method
===================  =================  ========================================  =================
``ftq_order``        ``lfe_ftq``, 5     fetch, commit and truncation follow       induction
                     entries            allocation order                          (``abc pdr``)
``tfill_kill``       ``lfe_tfill``,     no open or queued line holding bytes      induction, depth
                     queue of 2 lines   from before a fence, clear or kill of     2 (``smtbmc``)
                                        their I-cache location is offered, and
                                        every offered line records the location
                                        of its bytes
``tcache_inval``     ``lfe_tcache``,    no stored line or write in progress       induction, depth
                     2 sets of 8 ways   holding bytes from before a fence, clear  2 (``smtbmc``)
                                        or kill of their I-cache location is
                                        delivered by a fetch read
``predecode_first``  ``lfe_predecode``  the first bundle after a flush gives its  induction, depth
                                        group in the next cycle                   2 (``smtbmc``)
``uopq_first``       ``lfe_uopq``, 32   the first group after a flush is on the   induction, depth
                     entries            output in the next cycle                  2 (``smtbmc``)
``ras_repair``       ``lfe_ras``,       top and depth equal the stack rebuilt     bounded, 5 cycles
                     8-bit addresses    from the committed blocks and the         (``smtbmc``)
                                        correct path's actions
``npc_redirect``     ``lfe_npc``,       a repair's lookup reaches every           bounded, 3 cycles
                     arrays cut,        predictor array with priority, and its    from a free state
                     512-bit history    block is offered to the FTQ two cycles    (``smtbmc``)
                                        later
``fetch_redirect``   ``lfe_fseq``,      the first block after a flush is taken    bounded, 7 cycles
                     ``lfe_itlb``,      by F0 when offered, a taken               from a free state
                     ``lfe_icache``,    window block reaches predecode two        (``smtbmc``)
                     arrays cut         cycles later, and a trace block is read
                                        when offered and decoded in the next
                                        cycle
``ras_buffer``       ``lfe_ras``, 16    at most the held blocks plus 3 buffer     induction, depth
                     buffer entries     entries are live, so the buffer never     2 (``smtbmc``)
                     behind 4 FTQ       fills
                     blocks
===================  =================  ========================================  =================

A bounded depth counts cycles from the first, in which reset is asserted, except in
``npc_redirect`` and ``fetch_redirect``, which start from a free state ("Redirect bound",
below). Induction covers every reachable state. ``make formal`` took 11 minutes 36 seconds (131,
26, 44, 19, 13, 75, 198 and 190 seconds for the eight proofs, in table order) on a machine with
a load average near 23, so it is part of ``make ci``. ``ras_buffer`` was added after that run
and took 7 seconds on its own. On the present RTL, ``fetch_redirect`` took 88 seconds on its
own at a load average near 11.

Each harness was also run on copies of the RTL with one deliberate fault, and each fault failed
its proof: for ``ftq_order`` a commit taken without checking the fetch pointer, an At at slot 0
that does not remove its entry, and a repair that leaves the fetch pointer in place; for
``tfill_kill`` a write queue that ignores the clear and a group taken into a line in the cycle
that kills its source; for ``tcache_inval`` a writer that takes a line whose source is killed
in that cycle, a data write that sets the valid bit in a kill cycle, valid bits that ignore
kills, and a write in progress that a kill of its own source does not cancel; for
``predecode_first`` a group emitted only in the second cycle of a bundle; for ``uopq_first``
an output register loaded only while rename is ready; for ``ras_repair`` a repair that restores
the depth without applying the block's actions again; for ``ras_buffer`` a repair that
allocates from the current pointer instead of its checkpoint's; for ``npc_redirect`` a repair that leaves
its lookup to be issued again; for ``fetch_redirect`` an I-cache hit taken only on a retry, and
a trace bypass that waits for an unfetched entry. The faults of ``tfill_kill``,
``tcache_inval``, ``predecode_first`` and ``uopq_first`` were run as bounded proofs of 9, 12, 6
and 6 cycles, which gave a trace for each. Leaving the change vector out of the fetch read's stop bit does
not fail ``tcache_inval``, because a kill or clear in the read cycle already clears the valid
bit that is read with the data. The stop bit serves lines held stale in P1.

FTQ order
~~~~~~~~~

The FTQ is instantiated with 5 entries and a 3-bit index, so the wrap at a depth that is not a
power of two and the unused index values are covered as at 48 entries. The harness keeps a
shadow queue in allocation order: the index of the oldest uncommitted entry, the number of
live entries and how many of them, from the oldest, have been fetched. It checks in every cycle
that:

* fetch offers exactly the oldest unfetched entry, and offers nothing while none is left or a
  repair is applied;
* prefetch stays between the fetch pointer and the youngest entry;
* a block is taken exactly when there is room and no repair;
* the repair source and the named entry follow the priority of back-end, decode and trace
  redirects;
* a commit retires the oldest entry, and only once fetch has taken it, so commit never passes an
  unfetched entry (each block carries its entry's index in the low bits of its start, so the
  training read-out shows which entry it retires);
* after a repair exactly the entries up to the named one are left (the named one too, unless
  an At at slot 0 removes it), which the checks above then see.

The harness assumes what the specification requires of the inputs. A commit names the oldest
uncommitted entry. A redirect names a fetched entry that is not committed before its cycle, a
redirect sampled in the repair cycle names a point no younger than the pending one, and a
decode or trace redirect in the cycle in which a back-end redirect is sampled names a point
younger than it. The trace bypass takes a block only when nothing is left to fetch. Commits
of unfetched entries are left to the environment, so the proof shows that the FTQ ignores
them. Delivery happens after the FTQ, in the fetch pipeline and the micro-op queue, which keep
FTQ order, and it is not part of this proof.

Trace fill after fences and kills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fill unit runs with a write queue of 2 lines and every other input free, apart from groups
being packed from lane 0. The harness picks one I-cache location and marks the micro-ops
decoded from it with bit 31 of their instruction, which the fill unit only copies. Marks stop
at the first fence.i or sfence.vma (``fence_clear``), cycle with ``tc_disable`` set, or kill of
that location after a marked micro-op has entered. From the next cycle on no line offered to
the trace cache (``wr_valid``) may hold a marked micro-op. A line offered in the cycle of the
fence or kill itself is dropped by the trace cache, which the next proof covers. In every cycle
an offered line with a marked micro-op must also list the marked location among its sources,
because the trace cache finds the lines to kill by their sources.

The proof is by k-induction at depth 2, with the harness read by ``read_slang`` as in the next
proof. Its invariants say that a marked group in the group register that is fit comes from the
location, and none is fit once the location is stale; that the open line's sources are packed
from the first up to its source count; and that the open line and every live queue slot that
hold marks list the location, and hold none once it is stale.

Trace-line invalidation
~~~~~~~~~~~~~~~~~~~~~~~

``tcache_inval`` proves the trace cache's half: the valid bits and source records, the writer
with its write in progress, the data array and the fetch read. The proof's copies of the
sources set 2 sets of the 8 ways (16 lines), 16-bit addresses and I-cache locations of 2 set
bits and 1 way bit, and raise the RAM wrapper's flop limit so that the data array is the
wrapper's flop model instead of macros. The replacement tree and the set hash work unchanged
at this size. The lookup is cut away, so its P0 results, P1 candidates and stale flags are
free in every cycle, and so are the writer's way choice and its check for a name the set
already holds. A free value can only add behaviour, so the property holds for any lookup
result and any replacement choice.

The harness marks lines as the fill-unit proof does: one I-cache location is picked, and a
marked line has bit 31 of an instruction set, which the trace cache only stores. It assumes of
the write port what the fill-unit proof shows, namely that a marked line lists the location
among its sources and that none is offered after the cycle of the first fence.i or
sfence.vma, cycle with ``tc_disable`` set or kill of the location that follows a marked
offer. From the next cycle on, no fetch read may succeed (``rd_ok``) with a marked micro-op.
A read that returns data in the cycle of the fence or kill was made before it.

The proof is by k-induction at depth 2. The harness is read with ``read_slang``, so that it
can name the unit's registers, and it holds the watched location in a register with a free
start value, because ``read_slang`` drops the ``anyconst`` attribute. The following invariants, each an assertion of its own, make
the property inductive:

* a busy writer that holds a marked line lists the location, and holds none once the location
  is stale;
* the line of a pending data write is not valid;
* while the chicken bit stays set, no line is valid and the writer is idle;
* a valid line with marks lists the location, and no valid line holds marks once the location
  is stale;
* once the location is stale, a read that can still succeed holds no marks.

The I-cache sends a replacement of a valid line and an L2 invalidation that hits as the same
kill broadcast, so one kill rule covers both. The two proofs meet at the write port: every
line the fill unit offers meets the trace-cache proof's assumptions. Together they show that
no micro-op of an open line, a queued line, a line being written or a stored line that was
built before a fence.i, a chicken-bit clear, or a replacement or invalidation of one of its
I-cache lines reaches the micro-op queue from the trace cache. Both halves hold in every
reachable state.

Return-stack repair
~~~~~~~~~~~~~~~~~~~

The return stack runs with its 32 slots and 64 buffer entries, but with 8-bit addresses
(``LFE_VA_W`` is set to 8 in the proof's copy of ``rtl/lfe_defs.vh``), because 64-bit ones left
the solver undecided within the time limit. The harness models the FTQ as up to 2 blocks in order, each with its checkpoint
and final actions, and the committed stack as the actions of every committed block applied to
an empty stack. In each cycle it may advance a block from P0 with any micro-BTB summary, give
the block in P1 any full actions (up to three pushes in all, embedded calls first), override,
repair at any held block and slot, repair naming nothing, and commit the oldest block. A
repair applies the named block's pushes before the redirect point and then the redirecting
instruction's action, taking its push address from the redirect or from the block's own
pushes. P1 overrides in the block's first P1 cycle whenever the summary differs from the full
actions or the unit reports a difference, as the specification requires. In every cycle in
which no override is due, the top and depth must equal those of the committed stack with every
held block applied in order, and the P1 block as well. Deeper slots are compared when pops
bring them to the top.

The harness is written against the return stack with several pushes per block (ports
``adv_pcnt``, ``p1_push``, ``rep_addr_own`` and the others of the section "lfe_ras" of
*Larawag-IFU microarchitecture*). The same harness also passed at 6 cycles, in 3 minutes 40 seconds, which is too
long to keep the target near five minutes, so ``ras_repair.sby`` stays at 5. In simulation the same property is checked by the testbench, which compares
``u_obs.ras_top`` and ``u_obs.ras_depth`` with its reference model after every redirect.

Return-stack buffer
~~~~~~~~~~~~~~~~~~~

The speculative buffer takes one entry for each block that pushes at all, at its advance from
P0 or at a repair or override that gives it pushes, and frees the oldest entry at the third
clock edge after a pushing block commits. Entries therefore belong to blocks, not to pushes,
and at most the FTQ's 48 blocks, the block in P1 and two commits on their way own one. That is
51 of the 64 entries, so the buffer never fills and a repair never meets a full buffer.

``ras_buffer`` proves this bound at a small size. The return stack runs with 16 buffer entries
and 8-bit addresses (``ENTRIES`` and ``IDX_W`` of ``lfe_ras.v`` and ``LFE_RAS_CKPT_W`` are
changed in the proof's copies) against a shadow FTQ of 5 blocks in order, the 4 FTQ entries and
a block waiting in P1 for one, which is one block more than the design can hold. Each held block
keeps the allocation pointer of its checkpoint and whether it owns an entry. In each cycle the
harness may advance a block from P0 with any summary, override in the block's first P1 cycle,
repair at any held block with any actions or name nothing, and commit the oldest block, which
reaches the unit through the training read-out's register as in the design. The harness counts
the entries that the specification frees. The properties are that the allocation pointer is at
most the held blocks plus 3 entries ahead of that count, and fewer than 16 ahead, strengthened
by the facts that each held checkpoint and the allocation pointer equal the count plus the
entries owned by the older blocks and the commits on their way. The same harness at 64 entries
behind 49 held blocks was still undecided after 7 minutes in ``smtbmc`` and 16 minutes in ``abc
pdr``, so the full size rests on the bound's form, held blocks plus 3, which gives 52 there with
the harness's extra block. In simulation the assertion ``a_buffer_room`` of ``lfe_ras_chk``
checks the full-size unit's own pointers, and the cover of a repair with a full buffer is
excluded from coverage with this proof as its reason.

First bundle and first group after a flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``predecode_first`` runs predecode at full size with every input free. From a flush or reset
until the fetch buffer offers a bundle, predecode holds nothing. The first bundle is taken to
meet the preconditions of the redirect bound: it is not the second half of a straddling
instruction, its first instruction ends inside the window and inside the block, no flush or
repair comes in its cycle, and the micro-op queue is empty, as it is after the flush. In the
next cycle ``pd_valid`` must hold lane 0. An invariant (no second phase, drop or carried half
while no bundle has come) makes the property inductive at depth 2.


``uopq_first`` runs the micro-op queue at full size with every input free, apart from the
rules its writers keep: a group is packed from lane 0, a decoded and a trace group never come
in the same cycle, and a group never holds more micro-ops than ``free_count``. From a flush or
reset until a group is written, the queue is empty. In the cycle after the first group is
written, ``m_uop_valid`` must equal that group's lanes and lane 0 must hold its first micro-op.
An invariant (both pointers equal and the output register empty while the queue is empty)
makes the property inductive at depth 2.

Redirect bound
~~~~~~~~~~~~~~

The bound on the first micro-op after a redirect is stated at the ports of ``lfe_top``, and the
whole path is far beyond these tools. We split it into one step per unit along *Larawag-IFU
microarchitecture*, "Pipeline" and "Trace delivery", and prove each step on its own units under
the specification's preconditions: rename is ready, no further redirect comes before the first
micro-op, the FTQ has room for the block, and the block hits (in the ITLB and the I-cache, or
in the trace cache). Cycle n ends at edge n, and the back-end redirect is sampled at edge 0.

For an I-cache hit:

=====  ===================================================  ==================  ==================
Cycle  Step                                                 Units               Proof
=====  ===================================================  ==================  ==================
1      the FTQ truncates the named entry and drives the     ``lfe_ftq``         ``ftq_order``
       repair
2, 3   P0 and P1 of the repaired block, which is offered    ``lfe_npc``         ``npc_redirect``
       to the FTQ in cycle 3 and written at edge 3
4      the FTQ offers the block, and F0 looks up the ITLB   ``lfe_ftq``,        ``ftq_order``,
       and sends the I-cache request                        ``lfe_fseq``,       ``fetch_redirect``
                                                            ``lfe_itlb``,
                                                            ``lfe_icache``
5      F1 hits and pushes the first window into the fetch   ``lfe_icache``,     ``fetch_redirect``
       buffer                                               ``lfe_fseq``
6      F2 registers the first group                         ``lfe_predecode``   ``predecode_first``
7      F3 decodes the group into the queue's output         ``lfe_decode``,     ``uopq_first``
       register                                             ``lfe_uopq``
8      the first micro-op transfers at edge 8               ``lfe_uopq``        ``uopq_first``
=====  ===================================================  ==================  ==================

For a trace hit:

=====  ===================================================  ==================  ==================
Cycle  Step                                                 Units               Proof
=====  ===================================================  ==================  ==================
1      the FTQ truncates the named entry and drives the     ``lfe_ftq``         ``ftq_order``
       repair
2, 3   P0 and P1 select the trace line, and the block is    ``lfe_npc``,        ``npc_redirect``,
       offered to the FTQ in cycle 3. No entry is left      ``lfe_ftq``,        ``ftq_order``,
       unfetched, so fetch reads the line in the same       ``lfe_fseq``        ``fetch_redirect``
       cycle through the bypass
4      the trace group goes to the trace decoder and into   ``lfe_fseq``,       ``fetch_redirect``,
       the queue's output register                          ``lfe_uopq``        ``uopq_first``
5      the first micro-op transfers at edge 5               ``lfe_uopq``        ``uopq_first``
=====  ===================================================  ==================  ==================

Each step starts in the cycle after the previous one ends and hands on exactly one block, so the
steps add up to 8 cycles for an I-cache hit and 5 for a trace hit, the specification's limits.
The proofs meet as follows:

* ``ftq_order`` shows that ``rep_valid`` is asserted in the cycle after a back-end redirect is
  registered, that ``fetch_valid`` is asserted exactly while an unfetched entry exists and no
  repair is applied, and that ``bpu_wr_ready`` is asserted exactly while the FTQ is not full and
  no repair is applied. A redirect names a fetched entry, so after the repair the block written
  at edge 3 is the only unfetched entry. It is offered in cycle 4, or, as a trace block, taken
  through the bypass in cycle 3.
* ``npc_redirect`` shows that the repair's lookup goes to the BTB, TAGE, ITT and trace tags with
  ``lk_prio`` in cycle 1, that none of the predictor units refuses it, and that
  ``ftq_wr_valid`` is asserted in cycle 3 with the repair target as the block's start. A P1
  override of that block does not hold it back.
* ``fetch_redirect`` assumes what ``predecode_first`` and ``uopq_first`` show for the cycles
  after a flush: until fetch takes a block, F3 holds nothing and every queue entry is free.
  It shows that F0 takes the first block in the cycle it is offered,
  that a window block taken by F0 is at the head of the fetch buffer two cycles later, as the
  first window, with its start and no fault, and that a trace block is read in the cycle it is
  offered and gives lane 0 to the trace decoder in the next cycle.
* ``predecode_first`` and ``uopq_first`` take that bundle and that group as the first after a
  flush.

``npc_redirect`` and ``fetch_redirect`` replace the RAM wrapper with a stand-in
(``formal/ram_free.sv``) whose read returns a free value, held until the next read, so the
predictor arrays, the trace tags and the I-cache tags and data may hold anything. The copy of
the defines for ``npc_redirect`` sets a history ring of 512 bits, still longer than the longest
history (256 bits), because elaborating the update of the full ring took most of the proof's
time. Both start from a free state: reset is held off, and every register, including the ITLB
entries and the I-cache valid bits, may hold any value in the first cycle. The properties span a
repair or flush and the few cycles after it, so a bounded run from a free state covers a repair
or flush in every reachable state, and in states that cannot be reached as well. A failure must
therefore be checked for reachability before it is taken as a design error. ``fetch_redirect``
runs 7 cycles. It takes the first block offered three or four cycles after the last flush or
repair, which ``ftq_order`` and ``npc_redirect`` show for the I-cache path (the offer in the
third cycle after the repair). Any flush or repair may come before it, so the proof covers the
restarts after a decode redirect and a trace name mismatch as well.

The hits are assumed where the unit decides them: the ITLB answers the block's F0 lookup with
``lk_hit``, the I-cache finds the window in F1 (a valid way whose tag matches), and the trace
cache answers the read with ``rd_ok``. The last is the specification's definition of a trace-hit
redirect, whose first micro-op is written from the trace cache. Whether the line selected in
P1 is still intact when it is read, which the trace cache's write hold ensures, decides only
whether a redirect counts as a trace hit, and it is not proved. A trace block delivers 1 to 8
micro-ops, as every trace entry of the FTQ does. Every other input is free, including fills,
prefetches, invalidations, fences, walks and kills.

An I-cache install writes through the macro port that serves fetch, and ``req_ready`` is low in
an install cycle. An earlier form of this proof found that a fill unrelated to the redirect (a
wrong-path miss or a prefetch) could be installed in cycle 4 and hold F0 off, which a copy of
the harness started from reset reached in the sixth cycle. The I-cache now holds installs in the
third and fourth cycles after a flush or repair until F0 takes a request, except in a repair
cycle, and the proof passes. The harness has no trace cache, so the I-cache's ``trace_hold``
is a free input, which can only hold more installs back. The
top-level check grants the miss allowance only to the fills of the first block's own lines, so
it flags such a delay as well.

Coverage
--------

``make coverage`` builds every Verilator testbench of ``make test`` again with line and
cover-point coverage (``--coverage-line --coverage-user``), runs the same runs as the unit
testbenches and ``test-top`` (not the random programs of ``test-rand``), and merges the data
files of the runs with ``verilator_coverage``. The second simulator counts no coverage.
``dv/scripts/coverage.py`` then reports the RTL alone, per
unit of ``dv/coverage/units.tsv``: the units that ``lfe_top`` instantiates, each with its files
in ``rtl/``, and ``lfe_top``, the RAM wrapper and the shared definitions as three more. The
testbenches, the checkers in ``rtl/chk/`` and the macro models in ``rtl/sim/`` are left out.
Counts are summed over runs and over every instance of a module.

The coverage build gives the testbenches, checkers and macro models no line or branch points
(``dv/coverage/coverage.vlt``), while their cover properties are still counted, and it splits
every generated function at 1,000 statements. Without the two, the return-stack checker's
unrolled search put about 50,000 lines of C++ into one function, which the compiler could not
split and took more than 25 minutes of one core to compile.

* A line is covered when at least one of Verilator's points that lists it was hit.
* A branch is one of Verilator's ``if``, ``else``, ``elsif`` and ``case`` points, so an ``if``
  without an ``else`` gives two branches, and a ``case`` one branch per item. The points of the
  ``?:`` operator count toward lines only.

The target fails when any unit is below 90 % of its lines or of its branches, when a run leaves
no data file, when a line of the merged data cannot be read, when an RTL file with points
belongs to no unit, when an exclusion matches nothing, and when a test of the runs fails. It
writes every uncovered line and branch to ``uncovered.txt`` in its build folder.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one row each, with the file, the
point (``line`` for the line and every branch on it, or one branch kind), the text of the line
as it stands in the file and the reason. The reason is either that the line cannot be reached
by construction, with the construction named, or a proof, with the proof named. A line is
never excluded only because no test reaches it. The report prints how many lines and branches
the list removed.

The report also lists every ``cover property`` of the checkers and testbenches with its count.
Every cover named ``cov_<name>`` is a required cover, which includes those of "Cover points"
above. It fails the target when its count is 0, unless the README lists ``cov_<name>`` as a
known issue, and a ``cov_<name>`` that this plan or *Larawag-IFU design review* names but the
data lacks fails as well. The checkers' ``c_<name>`` covers are listed for reading and are not
required.

A run that stops on a failed check writes no data file. Such a run is no failure of the report
when the README lists it as a known issue, under its own name, as ``coverage-<run>`` for a
failure seen only in the coverage build, or as ``<testbench>-<test>-<seed>`` for a unit
testbench.

We measured the figures below with ``make -j3 coverage`` and ``VL_JOBS=2`` on the present
tree. No unit is below 90 %, so no test was added for coverage. ``exclusions.tsv`` removed 9
lines and 6 branches, all in ``hist_length`` of ``lfe_hist``. One top-level run,
``tc_callloop_tcoff``, stopped and left no data (see the README's known issues). The target
took 9 minutes on a machine with a load average between 6 and 9. It rebuilt the top level (6
of those minutes, beside a plain build of it) and the I-cache testbench, whose RTL had changed,
and kept the other unit testbenches. An earlier run that also rebuilt the trace-cache
testbench took 23 minutes of processor time. The same top-level build without
the split and ``coverage.vlt`` took 82 minutes, 42 of them processor time, at a load average
between 20 and 30. A full CI run with the target was not timed, but at this size it fits
beside the rest of CI's run, so ``coverage`` is part of ``make ci``.

=================  ========================  ========================
Unit               Lines                     Branches
=================  ========================  ========================
``lfe_npc``        1,097 of 1,098 (99.9 %)   313 of 314 (99.7 %)
``lfe_ftq``        178 of 178 (100 %)        52 of 52 (100 %)
``lfe_fseq``       113 of 113 (100 %)        39 of 39 (100 %)
``lfe_itlb``       139 of 148 (93.9 %)       41 of 44 (93.2 %)
``lfe_icache``     294 of 294 (100 %)        96 of 96 (100 %)
``lfe_predecode``  261 of 261 (100 %)        88 of 88 (100 %)
``lfe_decode``     213 of 218 (97.7 %)       58 of 63 (92.1 %)
``lfe_uopq``       42 of 42 (100 %)          10 of 10 (100 %)
``lfe_tcache``     416 of 416 (100 %)        126 of 126 (100 %)
``lfe_tfill``      376 of 376 (100 %)        86 of 86 (100 %)
``lfe_regs``       36 of 36 (100 %)          14 of 14 (100 %)
``lfe_ram_1rw``    3 of 3 (100 %)            2 of 2 (100 %)
definitions        3 of 3 (100 %)            none
``lfe_top``        none                      none
=================  ========================  ========================

``lfe_top`` holds only continuous assignments, which Verilator gives no points. What no run
reaches is the ITLB's fault on a non-canonical address and on a physical address that fails
its check, an access fault returned by the walker, the default arm of the walker's state
machine, five illegal-encoding arms of the decoders and one select arm of the BTB's read
request. The checkers' ``c_age`` (TAGE's useful-bit aging) was never reached.

Planted faults
--------------

We plant one-line faults in copies of the RTL to show that the tests see a broken design.
They are listed in ``dv/mutants/mutants.tsv``, one row each, with the unit, the file and line
as drawn, the old and new text of the line, and the test that must catch it. Rows are numbered
from 0 in table order. They are test bugs and never reach ``rtl/``.

``dv/mutants/mutants.py draw`` splits 30 rows across the units by their planned size in
lines of logic and draws each unit's lines with ``shuf``. Half of a unit's rows, rounded up,
come from control logic, which here means a line with a condition or a valid, ready, pointer,
state, flush, count, stall, busy, full, empty, hit, kill or stale term. The fault is the first
operator, in a shuffled order, that applies to the line. A line that guards an elaboration
check (``$error`` in a generate block) is not drawn, because its fault can only stop the build.

The table is committed before its rows are run. A row leaves it only when the mutated copy does
not build or the line is gone, and a later draw only adds rows, to bring a unit back to its
share. A row is run at the drawn line if the text is still there, otherwise at the nearest line
of the same file with that text, otherwise at the only such line in the unit's other files,
which follows a unit that was split. A row whose text is common (a reset branch, for example)
can therefore land in another block of its file after an edit, and the run prints the line it
used.

``mutants.py run`` copies the tree once, runs each row's test on the unmutated copy and then on
one copy per row. A row is killed when a testbench check, a bound assertion or a cycle watchdog
fires in a run that passes on the unmutated copy. A build error, a wall-clock time-out, or a
failure that the unmutated copy shows as well, is no kill. A survivor gets a test that kills it
or a proof that no output can differ. The proofs are SymbiYosys miters of the original and the
planted copy, listed in ``dv/mutants/equiv/proofs.tsv`` and run by ``make mutants-equiv`` with
10 minutes each, and an undecided proof fails. At most two survivors are waived, each with its
reason in ``dv/mutants/waived.tsv``. A survivor listed as ``mutant-NN`` in the README's known issues
does not fail the run. A unit's rows join ``make mutants`` when its own tests first pass.

A row whose test is a list of runs (``test-top``, ``test-bpu`` or one test of it, and any
target for which ``make print-<target>-runs`` names the runs) is not run as a whole. The script
makes the list's runs by name, three at a time through ``DV_ONLY`` or one at a time through
``BPU_RUNS``, and stops at the first run in which a check fires that passes on the unmutated
copy. The order is fixed: each program once at seed 1, then the directed and trace-cache runs,
the other seeds, the ``_tctoggle``, ``_tcoff``, ``_pairoff``, ``_pairtoggle`` and ``_nopairs``
variants, and the kernel suite last. The unmutated copy makes each run once, when the first row
reaches it, so a row that survives still meets every run of its list on both copies. Every make
takes a slot from make's job server, the one of ``make ci`` or, when the script runs alone, one
that it serves itself with ``--jobs`` slots. The run prints the run that killed each row.

Three rows have left the table, each because its line was gone: a counter increment in
``lfe_regs``, the return stack's allocation-pointer reset and the trace cache's hit event, an
output that was removed because nothing read it. The rows after each moved up. Their units were
drawn again, and ``draw --extra`` added rows to the return stack, the BTB and the fill unit
after their logic changed, and rows 34 to 37 to next-PC select, the trace cache, the FTQ and the
I-cache after theirs did. Row 38 was drawn with ``draw --extra 1 --lines`` from the BTB
update's new pick of a window's two ways, ``draw --extra 2 --since`` then drew rows 39
and 40 from the lines of the FTQ's exit record alone, and row 41 was drawn with ``--lines``
from the fill buffers' drop of unissued reads at a back-end redirect. When an After at a
transfer became a Branch without training, the changed lines were all declarations, which
the draw never takes, so ``draw --extra 1 --lines`` drew row 42 from the exit-record block
that such an After now reaches. The table holds 43 rows.

Each result below comes from ``mutants.py run`` on the tree in the last column, where the row's
test passed unmutated, and a proved row's from ``make mutants-equiv`` on that tree. ``34a329b``
is the tree on which the unread outputs of the trace cache, next-PC select and the FTQ were
removed, and ``797a629`` the one before it, with the same ``test-top`` of 101 runs. On
``34a329b`` the unmutated ``tc_callloop_tcoff`` fails, as the README's known issues list, so
that run kills no row there. Earlier trees are named by the runs of ``test-top`` they had: T45
(``test-bpu`` 12 runs and ``test-tcache`` 12), T72, and T101, the tree with embedded calls
(``test-bpu`` 16). The text of every row is still in the RTL, and the run prints the line it
used. A row marked "not run" has no result on any tree named here.

===  =========  ==================================================  ==================  =========  =========
Row  Unit       Fault                                               Test                Result     Tree
===  =========  ==================================================  ==================  =========  =========
0    ftq        back-end redirect pointer reset to all ones         ``test-ftq``        proved     34a329b
1    ftq        a named back-end redirect trains only when it is    ``test-ftq``        killed     6c91364
                an At
2    npc        reset branch of the P0 and P1 control registers     ``test-top``        killed     34a329b
                inverted
3    npc        old counter of a micro-BTB training hit read as     ``test-npc``        killed     earlier
                all ones
4    decode     AMO widths W and D illegal and every other width    ``test-top``        killed     34a329b
                legal
5    decode     under funct7 0100000, ``sub`` illegal and every     ``test-top``        killed     34a329b
                other funct3 legal
6    itlb       walker request valid in every cycle out of reset    ``test-top``        killed     34a329b
7    itlb       sfence.vma by address matches a walk whose upper    ``test-top``        killed     34a329b
                VPN differs
8    uopq       reset branch of the fetch sequencer's control       ``test-top``        killed     ea793f7
                registers inverted
9    icache     fill buffer freed only when stale and also flushed  ``test-icache``     killed     6c91364
                with an error
10   icache     fill buffer made stale only by fence.i and a        ``test-icache``     killed     6c91364
                matching invalidation together
11   icache     critical-half flags of the fill buffers set by      ``test-icache``     proved     34a329b
                reset
12   icache     data macro of the other half enabled on a request   ``test-icache``     killed     6c91364
13   predecode  group valid bits set by reset                       ``test-predecode``  killed     T45
14   predecode  group trace-source valid bit set by reset           ``test-top``        proved     34a329b
15   predecode  group unfit bit set by reset                        ``test-top``        proved     34a329b
16   btb        reset branch of the P1 hit registers inverted       ``test-bpu``        killed     T45
17   btb        P0 valid bit kept when the block advances           ``test-bpu``        killed     T101
18   btb        ITT write-buffer tail pointer never advances        ``itt_targets``     killed     T101
19   tage       reset branch of the training queue pointers         ``test-bpu``        killed     T45
                inverted
20   tage       provider counter falls to its minimum on a          ``learn_period``    killed     T101
                not-taken branch, and wraps at the minimum
21   tcache     P1 candidate 0 valid after reset                    ``test-tcache``     killed     T45
22   tcache     P1 set register reset to all ones                   ``test-tcache``     waived     T72
23   tcache     replacement tree bit 1 touched with the wrong       ``test-tcache``     killed     T45
                polarity
24   tfill      queued-line kill matches every set but the killed   ``test-tcache``     killed     T45
                one
25   tfill      conditional-branch count of a line starts at all    ``test-tcache``     killed     T45
                ones
26   tage       useful bits cleared neither by reset nor by aging   ``reset_traffic``   killed     T101
27   regs       control register written by any write or any        ``test-top``        killed     T101
                access to its address
28   ras        a block's pushes recorded in the buffer only when   ``test-ras``        killed     T101
                it has none
29   ras        buffer taken as full when it is empty               ``test-ras``        killed     T101
30   ras        embedded call records never push                    ``test-top``        killed     797a629
31   btb        window block trained only when it has no exit or    ``test-bpu``        killed     T101
                P1 took it from the table
32   tfill      every micro-op of the open line taken from the      ``test-tcache``     killed     T101
                lanes
33   tcache     replacement touch pending after reset               ``test-tcache``     killed     6c91364
34   npc        next PC and suppress bit loaded only when an        ``test-npc``        killed     6c91364
                override meets an advance
35   tcache     a committed data write leaves its line invalid      ``test-tcache``     killed     6c91364
36   ftq        one-hot fetch select moved only when a fetch and a  ``test-ftq``        killed     6c91364
                trace take meet
37   icache     error of a fill buffer raised on a lookup match     ``test-icache``     killed     6c91364
                alone
38   btb        the window's upper way taken as its lower way in    ``test-top``        killed     cdbe13a
                training
39   ftq        exit record written only over a free record of      ``test-ftq``        killed     63ffd14
                another kind
40   ftq        exit record written into every free record after    ``test-ftq``        killed     63ffd14
                the exit
41   icache     a fill buffer dropped at a redirect left waiting    ``test-icache``     killed     aee1eed
                for AR
42   ftq        exit record left out at a call, return or co-       ``test-ftq``        killed     c2157a1
                routine, and written as kind NONE at every other
                exit
===  =========  ==================================================  ==================  =========  =========

Row 3 was killed by ``test-npc`` at its place in ``lfe_ubtb.v`` on an earlier tree that this
plan does not name. On ``34a329b`` the runs of rows 8 and 27 were stopped before they ended
(both were killed by ``test-top`` when ``make mutants`` ran every row on ``ea793f7``),
and rows 1, 3, 9, 10, 12 and 33, queued behind them, never started. Row 33 was drawn on that
tree. Rows 1, 9, 10, 12 and 33 to 37 were then run on ``6c91364``, the merged tree. Row 33
survived ``test-tcache`` there, because no case resets the trace cache right after a hit and
then fills the set of that hit until a line is replaced, where the extra touch of the
replacement tree would change the victim. The trace cache's checker now asserts that the tree
is touched only in the cycle after a hit (``a_touch_after_hit``), and every run of
``test-tcache`` kills the row with it.

Row 39 leaves a dropped buffer marked as waiting, so its read still goes out on AR after the
redirect. The I-cache model fails every seed of ``test-icache`` on it.

After ``34a329b`` the FTQ, next-PC select, the history ring, the prefetcher and the trace cache
were changed around the lines of rows 0 to 2, 21 to 23 and 33, but none of those lines. These
rows have not been run on the changed logic, and neither have rows 34 to 37, which were drawn on
it.

Row 30 was drawn with ``test-ras`` as its test, which does not contain ``lfe_ras_acts``. It
survived there and now names ``test-top``. There the trace blocks of ``tc_callloop`` push zero
for their embedded calls, and the return-stack comparison after a redirect sees a top of zero
where the correct path has the call's return address (six times). The unplanted tree passes
that run.

Row 16 was drawn in the BTB's write-buffer block, and after edits to the file its text is
nearest to the reset branch of the P1 hit registers, where it ran.

Row 38 makes training read a spilled window's two ways in the wrong order. The BTB checker's
``a_write_ordered`` fires in the ten runs of ``test-top`` whose windows spill, among them
``tc_callloop_tcoff``, the three ``switch`` seeds and ``suite_list``.

On ``c2157a1``, where an After at a transfer is applied as a Branch of that instruction, rows 1,
39, 40 and 41 were run against ``test-ftq``, and all four were killed. The other rows were not
run on that tree.

Rows 18, 20 and 26 survived ``test-bpu`` until it checked what they break. Each now names one
run of ``test-bpu`` (``make test-bpu-<run>`` runs the seeds of that run in the list). We ran
each planted copy against that run on the same testbench and program as the passing unplanted
run.

* Row 18 leaves the ITT unable to learn, and ``itt_targets`` (seed 2) misses 992 indirect jumps
  per thousand against its limit of 20. The unplanted design misses none.
* Row 20 makes a tagged counter at 0 wrap to 7 on a not-taken update, so the loop exit of
  ``learn_period`` is mispredicted every other period, 64.8 blocks per thousand against its
  limit of 5. The unplanted design mispredicts none.
* Row 26 leaves the useful bits as they were before reset. Both ``reset_traffic`` seeds see
  blocks with useful bits set between a reset and the first commit, seed 2 in the first blocks
  after the reset at time 0, whose flops start random. ``learn_phases`` does not catch it,
  because the blocks after its mid-run reset read the rows of an empty history, which the
  first phase never trained, and its second phase learns as fast, since a blocked allocation
  clears the useful bits of its rows.

Rows 14, 15 and 23 survive their tests. Each changes the reset value of a register that is
loaded together with a valid bit and read only while that bit is set. The fill unit is the only
reader of the predecode sideband of rows 14 and 15, and it uses the sideband only with a valid
group. ``make mutants-equiv`` proves both rows unobservable on predecode, decode and the fill
unit wired as in ``lfe_top``, with the configuration ``predecode_sideband_reset.sby`` (about
three minutes each). Row 23 is waived, because its register also reaches next-PC select, and a
proof would need that unit as well.
