Test plan
=========

Every test is self-checking, runs on fixed seeds with assertions on, and ends with a cycle
watchdog. Expected values come from models written from *Larawag-IFU interface specification*
and *Larawag-IFU microarchitecture*, never from the RTL. The bound checkers in ``rtl/chk/`` run in
every test that includes their unit.

Unit testbenches
----------------

Only the hardest units have a testbench of their own. The other units are tested at the top
level.

=================  ==================  ============================================================
Target             Unit                What it drives
=================  ==================  ============================================================
``test-ftq``       ``lfe_ftq``         random BPU writes, fetch takes and ordered commits, all
                                       three redirect kinds (also on the committing entry and
                                       naming no entry), decode redirects, full and empty, reset in
                                       mid-traffic and every input in the first cycle after reset
``test-npc``       ``lfe_npc``         micro-BTB allocation, counters and replacement, no-bubble
                                       taken exits, FTQ-full stalls, history ring writes and
                                       repair, reset in mid-traffic
``test-icache``    ``lfe_icache``      random hit and miss streams with retries, AXI latency,
                                       backpressure, interleaved beats and error responses,
                                       invalidations and fence.i racing fills, kills, flushes,
                                       reset in mid-traffic, and one directed test for each
                                       I-cache counterexample of the protocol models
``test-predecode`` ``lfe_predecode``   random mixed RVC and 32-bit code against an independent
                                       expansion table, right and wrong predictions, straddles
                                       with and without a faulting continuation, first-window
                                       faults, credit stalls, flushes and kills
=================  ==================  ============================================================

Top level
---------

``test-top`` runs every program in ``dv/tests/cases/`` on three seeds with random rename stalls,
random L2 and walk latency and random back-end delays, in Verilator. ``test-sim2`` runs each
program once, the directed runs, and one run from a random two-state start in the second
simulator. The reference model checks the four invariants of the specification: the delivered
correct-path stream equals Spike's committed stream, no hit returns stale bytes, the history
after every named redirect equals the correct path's, and every redirect yields its first
micro-op within the bound.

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
``axi_error``       an AXI error response on a demand fill
``inval_race``      invalidations racing fills of the same line
``reset_traffic``   reset of the block and the models with a fill and a walk outstanding, then
                    every input port in the first cycle after reset
``measure_*``       the measurement conditions of the specification (``make measure``)
==================  ============================================================================

Planned cases
-------------

These cases wait for units that are not built yet. Each becomes a directed test when its unit
lands.

* A not-taken branch ends an open trace fill line, the next block hits the trace cache, and the
  branch resolves taken. The line must not hold the taken path.
* A partial trace hit whose second embedded branch is mispredicted.
* A redirect in the same cycle that a trace fill completes.
* A window block in F0 gets the old translation while sfence.vma is accepted. No trace line may
  be built from it.
* A trace line is rewritten with the same name and fewer micro-ops while an older FTQ entry
  names it. The entry must take the mismatch redirect.
* A completed trace line waits in the write queue when fence.i or sfence.vma is accepted. It
  must never be written.
* A trace-tag write or a full training queue meets the first prediction after a redirect. The
  trace-hit redirect limit of 5 cycles must still hold.
* A call commits and frees its return-stack buffer entry, followed by 32 more calls, then the
  return. The return stack must equal the correct path's after every redirect.
* Deep recursion with delayed commit and a mispredict. The redirect bound must hold.
* The FTQ is filled by holding rename, then a redirect names the oldest entry with blocks of
  three taken transfers in flight (once blocks can hold more than one). The history must equal
  the correct path's.
* The chicken bit is set in mid-traffic. Every trace line must be cleared and fills must stop.
