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
``test-ftq``        ``lfe_ftq``         random BPU writes, fetch takes and ordered commits, all
                                        three redirect kinds (also on the committing entry and
                                        naming no entry), decode redirects, full and empty, reset in
                                        mid-traffic and every input in the first cycle after reset
``test-npc``        ``lfe_npc``         micro-BTB allocation, counters and replacement, no-bubble
                                        taken exits, FTQ-full stalls, history ring writes and
                                        repair, reset in mid-traffic
``test-icache``     ``lfe_icache``      random hit and miss streams with retries, AXI latency,
                                        backpressure, interleaved beats and error responses,
                                        invalidations and fence.i racing fills, kills, flushes,
                                        reset in mid-traffic, and one directed test for each
                                        I-cache counterexample of the protocol models
``test-predecode``  ``lfe_predecode``   random mixed RVC and 32-bit code against an independent
                                        expansion table, right and wrong predictions, straddles
                                        with and without a faulting continuation, first-window
                                        faults, credit stalls, flushes and kills
==================  ==================  ============================================================

Top level
---------

``test-top`` runs every program in ``dv/tests/cases/`` but the trace-cache ones (``tc*``) on
three seeds with random rename stalls, random L2 and walk latency and random back-end delays,
in Verilator. ``test-sim2`` runs each of those programs once, the directed runs, and one run
from a random two-state start in the second simulator. The reference model checks the four invariants of the specification: the delivered
correct-path stream equals Spike's committed stream, no hit returns stale bytes, the history
after every named redirect equals the correct path's, and every redirect yields its first
micro-op within the bound. Every run also prints cover counts, taken from the ports, of the
situations that the directed runs aim at, and a run can require some of them to be non-zero.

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
``measure_*``       the measurement conditions of the specification (``make measure``)
==================  ============================================================================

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

====================  ============  ======================================  ==========================
Run                   Program       What it drives                          Required cover
====================  ============  ======================================  ==========================
``tc_partial``        ``tcbranch``  three conditional branches in one       a Branch redirect at the
                                    window and trace line, the second       second or later branch of
                                    random, so a line is partly right       its FTQ entry
``tc_redirect_fill``  ``tcbranch``  every redirect waits for a held group   a redirect in the cycle of
                                    with a call or ``jalr`` and goes out    such a transfer
                                    with it
``tc_fencei_fill``    ``tcbranch``  random fence.i held until a fill is in  fence.i with a fill in
                                    flight, dense invalidations of hot      flight after a line was
                                    lines to keep fills going               delivered twice
``tc_inval_smc``      ``tcsmc``     a store into the line of a running      an invalidation of a line
                                    spin loop, fence.i later, and dense     delivered twice, the last
                                    invalidations of hot lines              time at most 16 cycles
                                                                            before
``tc_inval_remote``   ``tcremote``  the same store handed to the L2 model   a patch, and the same
                                    as another core's write, with no        invalidation cover
                                    fence.i
``tc_sfence_f0``      ``sv39``      random sfence.vma and invalidations of  an AR within 4 cycles of
                                    hot lines, so that fetch misses around  an accepted sfence.vma
                                    each sfence.vma
``tc_way_rewrite``    ``tcalias``   sixteen callees at one 4 KB page        block starts sharing their
                                    offset, rename held 80 cycles in every  page offset within 16
                                    200 to fill the FTQ                     blocks
``tc_tag_first``      ``tcbranch``  random replays of 4 % of the            a redirect 1 to 4 cycles
                                    micro-ops, between short lines          after a line end
``tc_name_mismatch``  ``tcalias``   the aliasing callees, rename held 100   aliasing starts, and
                                    cycles in every 150, dense              invalidations of lines
                                    invalidations of hot lines              being delivered
====================  ============  ======================================  ==========================

In ``tc_inval_remote`` Spike runs the program's own store without fence.i and fetches the new
bytes at once. The testbench applies that store through the L2 model (image written, then the
line invalidated) and restarts fetch after the store with an After redirect once the
invalidation is accepted. The redirect is the testbench's way of ordering the patch against
Spike's stream, and the invalidation alone must make the new bytes reach the micro-ops.

Every directed run, the ones above and those of ``test-top``, also has a ``_tctoggle`` variant
in ``DV_TRACE_RUNS`` that writes ``CTRL`` at random points (``+tc_toggle_per_mille=5``) and
fails unless ``TC_DISABLE`` was set at least once. It expects the last value written when
``CTRL`` is read at the end.

Checks that wait for a unit
---------------------------

Two checks are built into the testbench and turned on in ``dv/dv.mk`` when their unit lands.

``DV_RAS_CHECK`` compares ``u_obs.ras_top`` and ``u_obs.ras_depth`` in the cycle of
``hist_check`` with the correct path's return stack after every instruction that retires
before the redirect point, and after the named instruction itself for Branch and After. The
model is a 32-entry circular stack under a depth count from 0 to 63. A push writes slot
``depth mod 32`` and then raises the depth unless it is 63. A pop lowers the depth unless it is
0. The top is slot ``(depth - 1) mod 32``, or 0 at depth 0. ``CALL`` and ``ICALL`` push,
``RET`` pops, and ``CORET`` pops, then pushes. It was run only against a stand-in
observation point that reads zero, where it fires as expected.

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
``RENAME_STALLS``                    exact, cycles with ``m_uop_valid[0]`` high and ready low
``BLOCKS``                           at least the slot-0 micro-ops transferred, and at least the
                                     commits
``TC_HITS``                          at most ``BLOCKS``, 0 when ``TC_DISABLE`` was set throughout
``TC_PARTIAL``                       at most ``TC_HITS``, 0 when ``TC_DISABLE`` was set throughout
``TC_FILLS``, ``TC_KILLS``           ``TC_KILLS`` at most ``TC_FILLS``, both 0 when ``TC_DISABLE``
                                     was set throughout
``DREDIRECTS``                       at most ``BLOCKS``
``IC_ACCESSES``                      at least ``IC_MISSES``, at most the cycles
``PF_USEFUL``                        at most ``PF_ISSUED``
``ITLB_LK_MISSES``                   at least ``ITLB_MISSES``, at most the cycles
``P1_OVERRIDES``                     at most the cycles
``TC_DROPS``                         read and printed only
===================================  ==============================================================

On the design as committed, the exact checks of ``CYCLES``, ``UOPS``, ``REDIRECTS``,
``ITLB_MISSES`` and ``IC_MISSES`` with ``PF_ISSUED`` pass on ``loops`` and ``sv39``, and the
counters that are not built yet read zero and fail.

Prefetch checks
---------------

The L2 model asserts that no line is read twice at once on AR unless the earlier read is
stale. A read is stale when fence.i or an invalidation of its line is accepted while it is in
flight, or up to 32 cycles before its AR handshake, because a fill buffer can be allocated
before its AR goes out. The check is on in every run and did not fire in the directed, trace
and sample random runs on the design without prefetch. Every run prints the number of AR
reads and how many of their lines were later delivered on the correct path.

Planned cases
-------------

These cases wait for units that are not built yet. Each becomes a directed test when its unit
lands.

* A not-taken branch ends an open trace fill line, the next block hits the trace cache, and the
  branch resolves taken. The line must not hold the taken path.
* A completed trace line waits in the write queue when fence.i or sfence.vma is accepted. It
  must never be written.
* A call commits and frees its return-stack buffer entry, followed by 32 more calls, then the
  return. The return stack must equal the correct path's after every redirect.
* Deep recursion with delayed commit and a mispredict. The redirect bound must hold.
* The FTQ is filled by holding rename, then a redirect names the oldest entry with blocks of
  three taken transfers in flight (once blocks can hold more than one). The history must equal
  the correct path's.
* The chicken bit is set in mid-traffic. Every trace line must be cleared and fills must stop.
  The ``_tctoggle`` runs drive this, but only the stream and the counters can show it.
