# Larawag-IFU

Larawag-IFU is the instruction fetch unit of a 64-bit RISC-V (RV64GC) out-of-order server core.
It predicts fetch blocks, fetches and decodes them, and hands up to eight micro-ops per cycle to
rename through one valid/ready interface. It is written in Verilog-2005 for ASAP7 with a 2.5 ns
(400 MHz) clock and is instantiated once per core, with only the hart ID differing.

```
 redirect, commit, context, fence.i, sfence.vma                      register port
        |                                                                |
   +----v--------------------------------+   +-----------+           +---v----+
   | P0  next-PC select, micro-BTB, RAS  |-->|  FTQ (48) |--prefetch  |  regs  |
   | P1  BTB + ITT, TAGE, trace select,  |   +-----+-----+     |      +--------+
   |     override                        |         |           |
   +------------------+------------------+         |           |
                      | tag lookup          F0     v           v        page walker
              +-------v-------+     +------------------------------+   +----------+
              | trace cache   |<----| fetch sequencer, 2-port ITLB |<->| req/resp |
              | 512 lines     |     +---------------+--------------+   +----------+
              | tags, data    |              F1     v                      L2
              +-------+-------+     +------------------------------+   +----------+
                      ^   |         | I-cache 64 KB, 4 fill buffers|<->| AXI4     |
              lines   |   |         | prefetch, invalidation       |<--| inval    |
              +-------+-+ |         +---------------+--------------+   +----------+
              | fill    | |                  F2     v
              | unit    | |         +------------------------------+
              +----^----+ |         | predecode, RVC, check        |--- decode redirect
                   |      |         +---------------+--------------+
                   |      |                  F3     v
                   |      |  trace  +------------------------------+
                   +------+-------->| 8 + 8 decoders, uop queue    |---> rename, 8 lanes
                                    +------------------------------+
```

## Release 1.0 and after

Release 1.0 was laid out by `make pnr` on every unit and part at 2.5 ns with no DRC or antenna
violation, `make eqcheck` proved every synthesized and routed netlist equal to its RTL, and
`make gate-sim` passed on the synthesized whole design. Since then, main has mended the return
stack after a call, return or co-routine that only predecode or the back end found, kept a
window's transfers past the fourth in a second BTB way, given the ITT four ways per set, kept a
not-taken branch at a window's end in the BTB, dropped unissued fills at a back-end redirect,
and made an After that names a transfer act as a Branch that trains nothing. Two-ahead
prediction is built: pairs of trace blocks predicted in one cycle and checked in P1 and P1B on
second read copies of TAGE, the ITT and the trace tags, two FTQ writes, two trace blocks per
cycle into a 48-entry micro-op queue, and two commits per cycle. Pairs are on after reset
and are turned off by `PAIR_DISABLE`; the pair runs that still fail are listed below. Since
then, P1 keeps a micro-BTB block that a repair wrote against BTB transfers that contradict it
until the BTB agrees, so a block whose first instruction changed length can no longer be
refetched in its stale form forever. The I-cache allocates no fill buffer for a lookup that
fetch has cancelled and holds installs in the third and fourth cycles after every flush or
repair, and while the trace line selected for the first block of a restart waits for its read,
the bound checkers look back into no reset cycle, and the constraints time every input
of the top and hold every output to the neighbours' minimum input delay. Every unit has been
laid out again under these constraints and meets 2.5 ns and hold, the whole trace cache with a
hold ECO after routing. The fill unit now plans its line rules a cycle early, and whole-design
synthesis builds for speed, so `make synth` meets 2.5 ns. The gate-level runs pass
on the netlist of `make synth`. The layout table below says on which RTL and under
which constraints each row was measured. The bandwidth
targets are still missed on several kernels of the suite, and training yields exceed the
specification's conflict limit on several. These and the other
known issues are listed below.

## Features

These work and are tested:

- Decoupled prediction and fetch through a 48-entry fetch target queue, with Branch, After and
  At redirects, decode redirects, trace name-mismatch repairs, ordered commit and training,
  and up to two writes, two fetch hand-offs and two commits per cycle.
- A two-stage predictor: next-PC select with a 64-entry micro-BTB (a taken branch costs no
  bubble, and back-to-back trace blocks none either), then a 4,096-entry 4-way main BTB, in which
  a window keeps up to eight transfers in two ways, with a 512-entry four-way indirect target
  table, a TAGE predictor (bimodal base and six tagged tables, three predictions per block) and a
  32-entry return stack with a 64-entry speculative buffer and a checkpoint in every FTQ entry. P1 overrides the micro-BTB with one bubble. A block applies
  up to three pushes of embedded calls and its exit's action, the micro-BTB carries each block's
  return-stack summary, and history folds and the return stack are repaired exactly at every
  slot on every redirect. TAGE, the ITT, the BTB and the return stack's commit stack take two
  committed blocks per cycle.
- Two-ahead prediction, on after reset and turned off by setting `PAIR_DISABLE`: the
  micro-BTB holds pairs of trace blocks, P0 issues both in one cycle, P1 checks the first and
  P1B the second one cycle later on second read copies of TAGE, the ITT and the trace tags, and
  each block has its own FTQ entry, history snapshot and return-stack checkpoint. A pair forms
  only when its first block has no return-stack action (narrower than the plan).
- A 512-line, 8-way trace cache of eight micro-ops per line from up to three basic blocks, with
  direct jumps and calls embedded, two paths per start address, partial hits up to the first
  diverging branch, a second path built for a start whose stored path keeps disagreeing, one
  tag RAM per way so that a tag write never refuses a lookup, second read copies of the tag and
  data arrays for two lookups and two line reads per cycle, a fill unit that builds lines from
  the decoded I-cache stream and follows trace deliveries, and kills on I-cache replacement, L2
  invalidation, fence.i, sfence.vma and the chicken bit.
- A 48-entry fully associative ITLB for Sv39 and Sv48 with 4 KB, 2 MB, 1 GB and 512 GB pages,
  ASIDs and global pages, permission checks, one walk in flight, sfence.vma by address and
  ASID, and a second lookup port for prefetch.
- A 64 KB 4-way non-blocking I-cache on ASAP7 fakeram macros, with four fill buffers on an AXI4
  256-bit read master, critical-half forwarding, FTQ-directed prefetch, error fills turned into
  access faults, L2 invalidation and fence.i.
- Predecode with RVC expansion, instructions straddling windows, lines and pages (with the
  upper-half fault flag), and a check of every predicted block.
- Eight RV64GC decoders on the I-cache path and sixteen on the trace path, which delivers two
  consecutive trace blocks per cycle while pairs are on, a 48-entry micro-op queue that takes
  sixteen micro-ops per cycle, and the control register, hart ID and twenty-three performance
  counters, each counting a registered event on a split 64-bit counter.

The port-level specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`,
the review of the plan `doc/design_review.rst`, the test plan `doc/test_plan.rst` and the
protocol models `doc/model_results.rst`. Software sees the registers through `sw/lfe_regs.h`.
The tools that run each step are listed in `tools/README.rst`.

## Building and testing

The test command, which `.ci/run` calls after installing the cross compiler and Spike, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the shipped build), `test` (the unit testbenches
of the FTQ, next-PC select, return stack, I-cache, predecode, predictor and trace cache, a
compile of `sw/lfe_regs.h` against the register map and the specification's register table, and
the top-level golden-stream tests in Verilator, with the trace-cache runs, six redirect-bound
runs, a `TC_DISABLE` toggle variant of every directed run, pairs on except in a variant with pairs off (`_pairoff`) of every
directed run, trace-cache run and kernel short form, runs that write `PAIR_DISABLE` at random, a back end
that commits up to two entries per cycle, and the short forms of the integer kernel suite, 64 seeds of
constrained-random programs each run twice (`test-rand`), and the programs, directed runs and
redirect-bound runs again in the second simulator), `elab` (the whole design read by synthesis, refusing latches,
loops, undriven and multiply driven nets), `mutants` (the planted-fault table, deliberate test
bugs each run on a copy of the RTL), `formal` (the SymbiYosys proofs of FTQ ordering, trace-line
invalidation in the fill unit and the trace cache, the first group after a flush in predecode
and the micro-op queue, return-stack repair, the bound on the return stack's live buffer
entries, and the redirect bound's steps in next-PC select and fetch, listed in the test plan's "Proofs") and `coverage`. The last builds the Verilator
testbenches of `test-top` and the unit tests again with line and cover-point coverage, runs the
same runs and prints the line and branch coverage of the RTL per unit, with every `cover
property` and its count (the test plan's "Coverage"). It fails below 90 % of the lines or of the
branches of any unit, and on a required cover that was never reached. Each Verilator build uses
`VL_JOBS` threads (4 by default), so a shared machine can pass `VL_JOBS=2`.

Outside CI:

- `make measure` runs the measurements and prints where the cycles of each run go (the test
  plan's "Cycle accounting"), and `make suite-bound` works out from each kernel's Spike log what
  its own branches allow.
- `make synth` synthesizes and times the whole design at the slow corner.
- `make pnr` lays out the units one by one in the stock OpenROAD flow (`syn/config.mk`,
  `syn/lfe_unit.sdc`), and `make pnr-UNIT` one of them. By default it builds every unit,
  next-PC select as its parts and glue, and the trace cache whole and by its parts.
- `make eqcheck` proves every unit's synthesized netlist, the top with its units as black
  boxes, and every routed netlist equal to the RTL.
- `make gate-sim` runs the `loops` program on the synthesized netlist from a random two-state
  start, and checks from X that every control output is known after reset. It synthesizes its
  own netlist, or takes the one that `make synth` wrote when given `GATE_NETLIST`.
- `make model` runs the protocol models, and `make mutants-equiv` the equivalence proofs of the
  planted faults that no test can catch.

The golden stream comes from Spike, installed from PyPI as `spike==0.0.5.dev20`, run with
`--log-commits` on programs in `dv/tests/cases/` built with Debian's `gcc-riscv64-unknown-elf`.
Spike also needs Debian's `device-tree-compiler`.

## Measured results

Measured by `make measure` under the specification's measurement conditions (rename always
ready, branch resolution 10 cycles and commit 20 cycles after delivery, L2 and walk latency 20). Each
kernel runs with pairs on (`PAIR_DISABLE` cleared at the start), again with `TC_DISABLE` set,
and again with pairs off. Bandwidth is committed correct-path micro-ops over the cycles from
the first redirect to the last commit, over the whole run. A redirect counts as a trace hit
when its first micro-op is written from the trace cache.

The integer kernel suite (the test plan's "Integer kernel suite", 0.6 to 1.0 million
instructions each):

| Kernel | Micro-ops per cycle | With `TC_DISABLE` | Ratio | Pairs off |
| --- | --- | --- | --- | --- |
| bits | 3.785 | 2.557 | 1.48 | 3.555 |
| crc | 6.532 | 2.815 | 2.32 | 4.787 |
| hash | 2.058 | 1.871 | 1.10 | 1.918 |
| interp | 4.025 | 2.908 | 1.38 | 3.271 |
| lexer | 1.532 | 1.279 | 1.20 | 1.461 |
| list | 4.943 | 3.212 | 1.54 | 3.761 |
| matmul | 5.475 | 2.975 | 1.84 | 5.436 |
| sort | 1.115 | 0.904 | 1.23 | 1.097 |
| strings | 1.916 | 1.405 | 1.36 | 1.857 |
| tree | 1.118 | 0.902 | 1.24 | 1.119 |
| suite total | 2.283 | 1.721 | 1.33 | 2.134 |

The feature programs, short tests rather than kernels:

| Program | Micro-ops per cycle | With `TC_DISABLE` | Ratio | Pairs off |
| --- | --- | --- | --- | --- |
| callloop | 1.735 | 1.532 | 1.13 | 1.663 |
| loops | 1.077 | 1.097 | 0.98 | 1.072 |
| recursion | 1.986 | 1.690 | 1.18 | 1.942 |
| rvc | 1.397 | 1.690 | 0.83 | 1.377 |
| switch | 0.536 | 0.458 | 1.17 | 0.525 |

`make measure` prints the full accounting of every run. Over the suite with pairs on, no trace
tag lookup is refused, neither the BTB nor TAGE drops a training update, and P1 overrides
cost 0 to 12.0 % of the cycles. Over the suite and the feature programs, every redirect served
from the I-cache delivered its first micro-op within 8 cycles, and every one of the 117,019
served from the trace cache within 5.

The pairs issued with pairs on and the specification's conflict limit follow. The last column
gives the cycles with a lookup conflict, a training yield or a data-array conflict, which must
stay at or below 3 % of every kernel's cycles. No lookup or data-array conflict was seen, so
every cycle counted is a training yield.

| Run | Pairs | P1B overrides | Lookup conflicts | Training yields | Data conflicts | Conflict cycles, % |
| --- | --- | --- | --- | --- | --- | --- |
| bits | 44,408 | 4,728 | 0 | 6,285 | 0 | 2.96 |
| crc | 46,129 | 63 | 0 | 218 | 0 | 0.20 |
| hash | 103,557 | 13,228 | 0 | 11,768 | 0 | 2.54 |
| interp | 64,818 | 17,635 | 0 | 18,484 | 0 | 8.29 |
| lexer | 145,145 | 16,320 | 0 | 9,002 | 0 | 2.11 |
| list | 111,492 | 908 | 0 | 15,376 | 0 | 8.44 |
| matmul | 76,780 | 962 | 0 | 1,997 | 0 | 1.56 |
| sort | 167,258 | 25,018 | 0 | 25,396 | 0 | 4.69 |
| strings | 169,971 | 12,600 | 0 | 16,450 | 0 | 4.28 |
| tree | 105,342 | 29,521 | 0 | 31,148 | 0 | 4.16 |
| callloop | 99 | 0 | 0 | 58 | 0 | 3.22 |
| loops | 146 | 34 | 0 | 106 | 0 | 3.99 |
| recursion | 21 | 1 | 0 | 135 | 0 | 9.50 |
| rvc | 72 | 3 | 0 | 14 | 0 | 1.57 |
| switch | 200 | 58 | 0 | 52 | 0 | 0.91 |

`make synth` synthesizes the whole design with the ASAP7 standard cells and fakeram macros at
the slow corner, with a 2.5 ns clock and every input but the clock and every output given a
fifth of the period (`syn/lfe_top.sdc`), holds the netlist to the cell libraries' 320 ps slew
limit, and builds for speed rather than area (`tools/README.rst`). On
the present RTL it gives 1,016,227 cells (153,387 registers) and 291,445 um2 with the macros,
and meets 2.5 ns. The netlist with an ideal clock keeps 41.8 ps at its worst endpoint, on a
path of 72 levels from the BTB's `p1_xfers_reg` to the return stack's `below_reg`, and
synthesis's estimate with layout wires, clock tree and port buffers keeps 0.0 ps on a path from
next-PC select's `p1_start_reg` to the same register. No endpoint has a negative slack, and the
worst input and output paths keep 71.3 ps and 1,208.3 ps.

The estimate's 0.0 ps is not a margin. Both runs built for speed with the clock given ended
with an estimate of exactly 0.0 ps, so its worst path was built to the clock and no further.
The return stack's update after a P1 override, reached from the BTB's and TAGE's P1 registers,
is the longest logic of the design and sets both figures.

The same RTL built for area, as `make synth` did before, missed by 101.8 ps on the netlist
(158 endpoints, total negative slack 9.1 ns) and by 38.2 ps in the estimate, and the RTL before
the fill unit's group plan missed by 99.5 ps (263 endpoints) and 168.1 ps. Built for area while
its worst path misses, the design is aimed at that path's period everywhere, so paths far from
the return stack failed or passed by the draw of the gate order. The fill unit's line build was the second group
on that RTL (119 endpoints, worst 63.7 ps short, from `grp_kind_reg` into `line_uop_reg`). With
the plan no endpoint of the fill unit is within 200 ps of the clock in either build.

The netlist keeps no cell names inside next-PC select, so the reports give only the start and
end of its paths. The same RTL gives the same netlist and figure on every run, but a small
change anywhere in the RTL or the constraints moves paths elsewhere by up to a few hundred ps
(`tools/README.rst`).

`make pnr` lays out each unit alone with its ports given a fifth of the period and every
output held until the neighbours' minimum input delay (`syn/lfe_unit.sdc`, one config
`syn/config.mk`). Next-PC select is laid out by its parts (the BTB, TAGE, ITT, micro-BTB,
return stack and P1 logic) and its glue, the trace cache whole and by its lookup, selection and
write parts, and the FTQ at half its depth, as the floorplan section of `doc/architecture.rst`
says. The table gives the run of plain `make pnr` on the present RTL in an empty build folder
(the run stopped when the disk filled during the FTQ's layout and was started again, which
laid out the FTQ and every unit after it anew). Every row is routed with no DRC or antenna
violation and no unrouted net, and meets setup and hold at the slow and the fast
corner. The whole trace cache (48 macros, with its second read copies) is laid out with the
clock tree's skew bounded to 50 ps. Its RAM clocks still arrive up to about 150 ps after those of
the registers that write them at the fast corner, so its route step ends with a hold ECO
(`syn/eco/lfe_tcache_hold.tcl`). The ECO buffers every end that keeps less than 5 ps of hold on
the extracted wires and at least 200 ps of setup, which on the present RTL were four RAM
write-data pins, three of them 0.4 to 1.2 ps short at sign-off without the ECO. The trace cache's worst setup path runs from
the input `kill_set` to the output `kill_event`.

The target fails unless every unit of `PNR_UNITS` meets all of the following at sign-off, on
the wires extracted after routing:

- no negative setup or hold slack at either the slow or the fast corner, and some path of each
  kind timed at both;
- one clock, of 2.5 ns, as timed and as written with the final netlist;
- no path exception, derate or second clock in the constraints written with the final netlist,
  which may hold only the clock, the port delays and design-rule limits;
- a minimum and a maximum delay on every port, every maximum at least a fifth of the period,
  no input minimum over 50 ps and no output minimum above -50 ps;
- no unclocked register, unconstrained end, combinational loop or port without a delay;
- no signal net of two or more pins left without a wire, no DRC violation from the router and
  no antenna violation;
- a GDS and an extracted parasitics file.

The target also fails when the units laid out do not cover every unit that `lfe_top`
instantiates. A unit is covered when it is laid out whole, or when its glue is laid out
together with every part that the glue's synthesis left as a black box, which is how next-PC
select is covered. A unit is synthesized and laid out again when the RTL, the unit
constraints, the config, the sign-off or reset script, its floorplan or ECO script, or the
layout's make include in `tools/` changes. The summary is read afresh on every run, and a
report that lacks a figure it needs fails the unit.

Two things are not checked. A wire that misses one of its net's pins is not found, because only
nets with no wire at all are counted, and the gates and wires of `lfe_top` itself between its
units are not laid out (`top-glue-layout`, `layout-open-wires`).

The checks of `make eqcheck` prove the synthesized and the routed netlist of every row equal to
its RTL, and the full-depth FTQ and the top with its units as black boxes too. On the present
RTL, `make eqcheck-lfe_icache`, `make eqcheck-lfe_tcache`, `make eqcheck-lfe_tfill` and
`make eqcheck-lfe_top_glue` were run and proved equivalent. The other checks were run before
the changes to those units, which left the RTL of every other unit as it was. The micro-op
queue's two checks let an unknown value of its reference match any value (`uopq-eqcheck`).

| Unit | Cells | Setup slack, slow (ps) | Setup slack, fast (ps) | Hold slack, slow (ps) | Hold slack, fast (ps) | Core (um2) | Utilization | Macros |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| lfe_btb (next-PC part) | 20,718 | 262.3 | 1189.7 | 72.0 | 32.8 | 55,878 | 46.8 % | 8 |
| lfe_tage (next-PC part) | 64,434 | 73.8 | 827.4 | 49.7 | 29.8 | 39,543 | 49.6 % | 56 |
| lfe_itt (next-PC part) | 12,007 | 772.9 | 1241.9 | 46.7 | 31.6 | 17,453 | 46.8 % | 4 |
| lfe_ubtb (next-PC part) | 127,267 | 420.1 | 983.7 | 80.8 | 37.0 | 41,357 | 50.9 % | 0 |
| lfe_ras (next-PC part) | 138,890 | 199.3 | 893.9 | 46.3 | 18.6 | 41,819 | 53.8 % | 0 |
| lfe_npc_p1 (next-PC part) | 2,119 | 164.6 | 853.7 | 0.0 | 0.0 | 570 | 66.6 % | 0 |
| lfe_npc_glue (next-PC glue) | 104,215 | 112.0 | 814.2 | 0.0 | 0.0 | 32,491 | 39.7 % | 0 |
| lfe_tcache | 176,789 | 34.0 | 552.0 | 73.8 | 9.2 | 263,280 | 47.7 % | 48 |
| lfe_ftq (24 entries) | 75,601 | 230.6 | 903.8 | 41.7 | 25.9 | 25,085 | 54.3 % | 0 |
| lfe_tcache_lookup (trace-cache part) | 7,931 | 685.3 | 1275.7 | 18.7 | 13.7 | 2,615 | 61.9 % | 0 |
| lfe_tcache_select (trace-cache part) | 959 | 841.6 | 1173.4 | 69.0 | 31.5 | 257 | 75.5 % | 0 |
| lfe_tcache_write (trace-cache part) | 6,279 | 892.6 | 1208.2 | 25.8 | 20.4 | 1,831 | 67.4 % | 0 |
| lfe_uopq | 80,046 | 471.3 | 1277.9 | 47.9 | 20.8 | 24,651 | 55.5 % | 0 |
| lfe_tfill | 48,483 | 298.4 | 1089.2 | 40.1 | 24.0 | 15,245 | 54.6 % | 0 |
| lfe_icache | 32,829 | 553.2 | 1044.7 | 49.0 | 24.9 | 66,000 | 46.5 % | 16 |
| lfe_itlb | 28,260 | 289.5 | 921.2 | 38.7 | 21.4 | 8,587 | 48.9 % | 0 |
| lfe_predecode | 16,435 | 216.5 | 869.9 | 37.5 | 26.3 | 4,287 | 50.0 % | 0 |
| lfe_fseq | 16,722 | 505.0 | 1114.0 | 15.2 | 16.3 | 7,386 | 40.0 % | 0 |
| lfe_regs | 7,856 | 998.5 | 1288.0 | 47.0 | 35.5 | 2,318 | 47.1 % | 0 |
| lfe_decode | 3,420 | 375.2 | 957.9 | 0.0 | 0.0 | 1,855 | 13.9 % | 0 |

In `lfe_decode` the hold slack of 0.0 ps is an input wired straight to an output, which meets
the -50 ps minimum output delay exactly. The paths behind the 0.0 ps of `lfe_npc_p1` and
`lfe_npc_glue` were not traced.

`make gate-sim GATE_NETLIST=build/synth/lfe_top.v` passed both its runs on the netlist that
`make synth` wrote from the present RTL: the `loops` program from a random two-state start
(2,878 micro-ops checked), and reset from X with every control output known 64 cycles after
its release. The target's own synthesis was not run on the present RTL.

| Target (specification) | Figure | Result | Measured by |
| --- | --- | --- | --- |
| Redirect to first micro-op, I-cache hit | at most 8 cycles | met, 8 at most | `make measure` |
| Redirect to first micro-op, trace hit | at most 5 cycles | met, 5 at most | `make measure` |
| Correct-path micro-ops per cycle | at least 4.5 on every kernel | met on crc, list and matmul, missed on seven kernels (1.115 at worst, suite total 2.283) | `make measure` |
| Bandwidth over `TC_DISABLE` | at least 1.4 times on every kernel | met on bits, crc, list and matmul, missed on six kernels (1.10 at worst, suite total 1.33) | `make measure` |
| Lookup, data-array and training conflicts | at most 3 % of the cycles of every kernel | missed on five kernels and three feature programs (9.50 % at worst, on recursion) | `make measure` |
| Stage logic at the slow corner | 2.5 ns | met, 41.8 ps on the netlist with an ideal clock and 0.0 ps in synthesis's estimate | `make synth` |
| Layout at 2.5 ns | every unit | met on every unit and part laid out, the whole trace cache with a hold ECO after routing; worst setup slack 34.0 ps (`lfe_tcache`) | `make pnr` |
| Line and branch coverage of the RTL | at least 90 % in every unit | met, lowest 94.6 % of lines (`lfe_itlb`) and 92.1 % of branches (`lfe_decode`) | `make coverage` |

Five kernels cannot reach 4.5 micro-ops per cycle under the fixed conditions whatever the front
end does, by the arithmetic of `make suite-bound` on their own branches (the `risk-*` lines
below).

## Known issues

Each line names the test, run or target that shows the issue, then the reason.

- `target-bandwidth`: after two rounds of changes with pairs on, the 4.5 micro-ops per cycle target is met on crc (6.532), list (4.943) and matmul (5.475) and missed on the other seven kernels (worst 1.115 on sort, suite total 2.283, `make measure`; the first round, before the last changes to TAGE training and next-PC select, gave the same seven misses with 1.107 at worst and a suite total of 2.257); back-end misprediction recovery takes 18 to 86 % of the cycles of the seven, and the cycles in which a window block behind a trace block is still on its way through F0 to F3 take up to 15.7 % (hash, `switch-gap`), see the accounting table below.
- `target-ratio`: after two rounds of changes with pairs on, the 1.4 times bandwidth over `TC_DISABLE` is met on bits (1.48), crc (2.32), list (1.54) and matmul (1.84) and missed on hash (1.10), interp (1.38), lexer (1.20), sort (1.23), strings (1.36) and tree (1.24), suite total 1.33 (`make measure`); the first round met it on strings too (1.42), and its best figures on the others were hash 1.10, interp 1.32, lexer 1.21, sort 1.26 and tree 1.25. Both modes lose the same misprediction cycles (46 to 86 % of the cycles of hash, lexer, sort, strings and tree with pairs on), and interp loses another 19.3 % to an empty FTQ (`prediction-throughput`).
- `lexer-miss-run`: `measure_lexer_pairoff` takes 447,416 cycles (1.461 micro-ops per cycle) against 445,629 (1.467) one block per cycle before the miss run of the second-path rule, whose decode-redirect share rose from 0.6 to 1.1 % of the cycles; the cause is not found.
- `switch-dispatch-return`: 160 of the 315 back-end redirects of `measure_switch` come from its dispatch `jr t0`, which the RISC-V hint rules make a return (`rs1` is `x5`), so P1 predicts it from an empty or stale return stack; the ITT learns mispredicted returns, but P1 takes every return's target from the return stack. Taking the ITT's target for a return whose ITT lookup hits was tried and left the 161 return mispredictions unchanged, because half the dispatches pick a random case and the program runs only 160 rounds, so it is not in the design.
- `hash-loop-exits`: hash mispredicts about 2,300 more conditional branches than the model predictor (13.80 against 11.34 per 1,000 micro-ops, `make measure`), earlier found nearly all on three loop exits whose trip count equals an earlier loop's (`0x800002fe`, `0x800000ec`, `0x80000374`); allocating in every free table did not recover them, and the two-bit history pairs are the probable cause, which is not proven.
- `return-empty-stack`: found while tracing the redirect-bound runs, not a failing check: next-PC select predicts a return from an empty return stack (depth 0, top 0), so the wrong path fetches address 0 and starts walks and fills of page 0 (54 such blocks in `straddle_fault`, 80 in `rand_12`), which cost walker and fill-buffer time that later redirects wait for.
- `btb-after-taken-cond`: found by reading, not seen failing: a block committed after an After at a branch that was predicted taken drops that branch from the BTB, as before, so it is missed on its next taken pass (performance only).
- `ftq-stale-exit-record`: found by reading, not seen failing: a record that the BTB wrote for a call, return or co-routine at an instruction that resolves as a non-transfer stays at the exit when an After names that instruction, and would give its return-stack action to repair and commit; predecode's check of every predicted transfer drops such records at a decode redirect first, so no run has reached it.
- `list-fill-drop`: `measure_list_pairoff` takes 239,491 cycles (3.761 micro-ops per cycle) against 208,341 (4.323) one block per cycle before the I-cache began dropping the fills not yet on AR and the demand miss of the squashed F1 block at a back-end redirect; builds just before and after that change gave 208,341 and 246,971 cycles, the extra cycles showed as an empty FTQ (55.5 % of the cycles of the pairs-off run now), and the cause is not found. With the trace cache on, TAGE drops no update on list any more (5 with `TC_DISABLE`).
- `interp-short-blocks`: `measure_interp_pairoff` takes 274,467 cycles (3.271 micro-ops per cycle) against 262,274 (3.423) before the I-cache held installs while the trace line selected after a restart waits for its read. Its trace blocks carry 5.1 micro-ops against 5.6, so it delivers 190,274 trace blocks against 174,255 and trains 179,355 blocks against 163,637, and P0 yields a lookup to a training write in 6.2 % of the cycles against 1.6 %, which accounts for nearly all of the loss. Back-end redirects are about the same (2,191 against 2,215), the run with pairs on is unchanged, and why its trace blocks are shorter is not traced.
- `switch-gap`: a window block behind a trace block enters F0 only after the trace block has left the FTQ head, so its group reaches the queue three cycles after the trace group, and these cycles are the largest loss of the delivery path with pairs on (15.7 % of the cycles of hash, 10.6 % of lexer, 6.4 % of bits, `make measure`). Taking that window block into F0 in the cycle of the trace read was built and took hash from 465,646 to 442,789 cycles, with crc at 95,495 against 135,943 cycles because the fill unit built longer lines and strings at 389,288 against 383,159 because of more back-end redirects, but `measure_lexer` then stopped on the next-PC select's chain check (a block at `0x80000254` written after one whose next PC is `0x8000023a`, with no repair between them), whose cause was not found, so it is not in the design.
- `prediction-throughput`: with pairs on, crc and interp still spend 9.5 and 19.3 % of their cycles with no unfetched FTQ entry, because P1 overrides cost 3.8 and 12.0 % of their cycles, and P1B overrides another 5.0 % of the cycles of interp (`make measure`).
- `gate-sim-memory`: the random-start run of `make gate-sim` peaked at 14.3 GB on the netlist of `make synth` of the present RTL (about 11 GB on the target's own netlist of release 1.0, when the out-of-memory killer ended it twice while other jobs shared the machine), so it must run with that much memory free.
- `gate-sim-obs`: the gate-level golden-stream run leaves out the history and return-stack checks, because their observation points read nets inside the units that the synthesized netlist does not keep.
- `synth-margin`: `make synth` meets 2.5 ns on the present RTL, but with 0.0 ps in synthesis's estimate and 41.8 ps on the netlist, both on the return stack's update after a P1 override (72 levels from the BTB's and TAGE's P1 registers to `below_reg`). Built for area, the same RTL misses by 101.8 ps on the netlist and 38.2 ps in the estimate. The path was not shortened in the RTL, so a change to next-PC select or the return stack can make the target fail again.
- `synth-slew`: synthesis holds the netlist to the libraries' 320 ps slew limit, but 5,639 nets stay over it (`make synth` on the present RTL), which are left to the layout's repair.
- `sim2-measure-figures`: `make measure` runs in Verilator only; a measure run in the second simulator takes a different number of cycles, because state that reset leaves unset (predictor and trace payloads) starts differently, which changes performance only.
- `pair-rule`: a pair forms only when its first block has no return-stack action, its second block does not exit by a return, and both take at most three history pairs, which is narrower than the plan (its first-block-return case with B's start kept in the entry is not built), so call-heavy code pairs less.
- `limit-conflicts`: with pairs on, P0 holds a lookup for a training write in more than the specification's 3 % of the cycles on interp (8.29 %), list (8.44 %), sort (4.69 %), strings (4.28 %) and tree (4.16 %), and on the feature programs callloop (3.22 %), loops (3.99 %) and recursion (9.50 %); no lookup conflict with a trace-fill write and no data-array conflict was seen (`make measure`, table of pairs and conflicts above). The first round, before the last changes to TAGE training and next-PC select, missed it on bits, interp, list (13.85 %), sort and strings.
- `ftq-tb-gaps`: found by reading the FTQ's unit testbench against the specification, not seen failing: its model has no prefetch pointer (a stuck or lagging prefetch passes), it accepts a training read-out latency of 0 to 2 cycles and does not require both read-outs of a commit cycle together (the bound checker requires 1), its stimulus delivers at most one entry per cycle so two-commit cycles rarely follow one another, and nothing counts two commits while the FTQ is full, a pair write or double commit across the index wrap, or a redirect in a cycle of two writes.
- `ftq-at-commit`: found by reading, not seen failing: the FTQ's unit model treats an At redirect at slot 0 that names an entry committing in the same cycle as a removal, so it expects that entry's training read-out without the cut, where the specification leaves the entry committed and empty. The unit stimulus turns such an At into a Branch and the top-level back end never commits an entry with no surviving micro-op, so the case is never driven.
- `tage-train-check-gaps`: found by reading the predictor testbench's TAGE training check, not seen failing: the check keeps its own write queue but takes the bank, rows and tags from the unit's hash, the directions and metadata from its request registers and the pop from the unit, so a fault in those passes; no run is required to reach an update that starts from a queued write, from the older block of its cycle, or finds its provider's entry replaced (replaced is seen in 2 of 52 runs), and no planted-fault row lies on that logic.
- `crc-pair-mispredicts`: with pairs on, the mispredictions of crc depend on back-end timing, and the cause of their steady pattern is not found. On the present RTL crc mispredicts 0.14 conditional branches per 1,000 micro-ops with pairs on, against 0.11 with pairs off and 0.04 for the model predictor, and back-end recovery takes 1.5 % of its cycles (6.532 micro-ops per cycle, `make measure`). Commit latencies of 12, 20 and 40 give 71, 99 and 89 back-end redirects. Before the I-cache held installs while the trace line selected after a restart waits for its read, the same latencies gave 83, 1,238 and 2,659, and at latency 20 crc ran at 5.011 micro-ops per cycle, with 1,173 mispredictions at the inner loop exit `0x8000012a` in a steady pattern of two every 96 cycles from cycle 85,700 on. That branch was predicted taken in a pair's first block that P1 confirms on TAGE's first copy, P1B's overrides of second blocks were right, and one commit per cycle did not remove the pattern. The present run parts from that one at its first redirect (cycle 68 against 67) and never enters the pattern, but with the cause unknown, nothing shows that the install hold removed the pattern rather than moved it out of these runs. matmul shows a related excess (`0x800001c6`, 413 against 21), where a P1 override of the block behind a pair turns a correct taken into not taken.
- `history-fold-check`: found by reading, not seen failing: the testbench's history check compares only the 64 newest bits of the history ring after a redirect, and nothing compares TAGE's folded histories, or the fold held for a pair's second block, with the ring, so a drift of the folds would pass every check.
- `ras-override-first-probe`: found by a probe, not seen in the suite: the predictor testbench's run `pair_cut` at seed 1, built with TAGE's 512x8 RAM models started from a fixed hash of their instance path instead of the simulator's random values, fails the return stack's checker `a_override_first` (an override after the block's first P1 cycle) at 309,965 ns, on the present RTL. The run passes with the project's own RAM models, and the cause was not traced.
- `bpu-pair_slots-2`: stimulus only, no mismatch: no After or At repair at slots 5 to 7 of a pair's first block is reached (1,133 pairs written, 269 second blocks on the correct path), with an After or At steered at every pair slot that still misses its repair.
- `bpu-train_full-1`: stimulus only, no mismatch: no TAGE or BTB training update was dropped, so the training queues were never seen full, although the back end now stalls commit for 40 to 120 cycles at a time and then commits two entries per cycle (2,485 cycles with two commits, TAGE queued a counter step for 4,988 of 29,740 updates).
- `bpu-pair_slots-1`: stimulus only, no mismatch: 18 pair-slot covers are not reached, every After and At repair at slots 4 to 7 of either block of a pair, the After at slot 3 of a first block and the Branch repair of a second block with embedded calls, because the call-heavy program forms few pairs (264 written, 103 second blocks on the correct path) and their blocks are short.
- `bpu-pairs-1`: fails since TAGE updates start from the newest queued counters: at cycle 51,684 the next-PC checker `a_chain_start` fires on a trace block at `0x8007e62e` that follows a next PC of `0x8007e61a`. The TAGE update check raised no error up to that point, so the changed predictions are thought to reach a case of the pair logic that the run did not meet before, but the cause is not found.
- `uopq-eqcheck`: `make eqcheck-lfe_uopq` proves the micro-op queue's synthesized and routed netlists equal to its RTL only with an unknown value of the reference allowed to match any value, because each bank holds three rows behind a two-bit row index, and a read of row 3 is unknown in the RTL and row 2 in the netlist; under the strict setting the check ended undecided twice. The queue's positions reset to row 0 and wrap after row 2, which the checker `a_row_range` checks in every simulation, but no proof shows that row 3 is never read, and the relaxed setting would also pass any other fault hidden behind an unknown value of the reference.
- `loops-kept-block`: `measure_loops` takes 2,656 cycles (1.077 micro-ops per cycle) against 2,406 (1.189) before P1 began keeping a repaired micro-BTB block against a contradicting BTB, and back-end conditional mispredictions rose from 102 to 117 (the I-cache mends alone leave it at 2,406 cycles), so with `TC_DISABLE` it now runs faster (1.097, ratio 0.98); the cause is not traced.
- `top-glue-layout`: `make pnr` lays out every unit that `lfe_top` instantiates, but not the few gates of `lfe_top` itself that join them (the pair-disable and fence-clear terms among them), which are timed only through the units' port budgets.
- `layout-open-wires`: `make pnr` fails a signal net of two or more pins that has no wire, but does not check that a routed net's wire reaches every one of its pins.
- `unit-clock-skew`: the port budgets of `syn/lfe_unit.sdc` cover hold on a wire between units laid out apart, but not the skew between the units' clock pins at the top, which no layout here measures.
- `bpu-found_calls-2`: stimulus only, no mismatch: ten required covers are not reached, the After and the At after a Branch at a found RET at slots 13 and 14, the After after a Branch at a found CORET at slots 13 and 14 and the At at slots 13 and 15, and the At at a found CALL at slots 14 and 15. Main never reaches its return and co-routine calls of slot 13 (it gets no further than its 199th call of 240), because an After that jumps to a function start empties the call stack, so that function's return goes to the program entry and main starts again. Four of these covers were reached before P1 began keeping a repaired micro-BTB block against a contradicting BTB, which changed the run's path. The run `found_returns` reaches the eight return and co-routine covers at seeds 1 and 2, with and without the pair bit; no run reaches the At at a found CALL at slots 14 and 15.
- `bpu-found_calls_nopairs-2`: the same as `bpu-found_calls-2`, with the pair bit set.
- `bpu-learn_phases-1`: an alias in T6 on this draw, not a fault of the design: 16.9 mispredicted blocks per thousand against the limit of 10, all at the patterned branch at `0x8007e048`. In the second phase the block at `0x8007e040` meets two histories (passes 0 and 5 of the loop's 12-pass cycle) that lead to opposite outcomes of the branch and fold to the same T6 row and tag (bank 0, row 0x105, tag 0x1a). T6 has no table above it to allocate in, so both histories train one counter, which stays taken, and the not-taken pass is mispredicted once every 12 passes. The testbench draws the second phase's patterns from the random stream that its other choices also use, so the path changed by kept repaired micro-BTB blocks drew these patterns. Given the same patterns, the RTL before that change mispredicts the same branch (20.2 per thousand), and the present RTL passes with the patterns that the earlier RTL drew. Seeds 2 to 7, and seed 1 with Verilator seeds 2 to 5, give 0.0.
- `bpu-learn_phases_nopairs-1`: the same as `bpu-learn_phases-1`, with the pair bit set.
- `risk-lexer`: the tokenizer's branches on random source-like text leave 24.8 mispredictions per 1,000 micro-ops (20.2 conditional, 4.7 indirect) under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.54 + 15 x 24.8 + 0.9 = 506 cycles (at most 1.98 per cycle).
- `risk-sort`: quicksort of random keys mispredicts 43.8 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.69 + 15 x 43.8 + 0.3 = 787 cycles (at most 1.27 per cycle).
- `risk-strings`: the parser's byte loops over random keys and values mispredict 19.0 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.64 + 15 x 19.0 + 0.6 = 416 cycles (at most 2.40 per cycle).
- `risk-hash`: hashing and comparing random words mispredicts 11.3 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.70 + 15 x 11.3 + 0.4 = 300 cycles (at most 3.33 per cycle).
- `risk-tree`: walks of a random search tree mispredict 35.9 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 6.63 + 15 x 35.9 + 1.4 = 690 cycles (at most 1.45 per cycle).

### Accounting with pairs on

Every cycle of each kernel's run with pairs on, given to one cause at the rename interface, in %
of the run's cycles (`make measure`, the test plan's "Cycle accounting").

| Run | Cycles | 8 micro-ops | Back-end | Miss | Decode | Mismatch | Override | Refusal | P1B | Lookup | Yield | Data | Partial | FTQ | Short trace | Short window | Switch | Window gap | Wait |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bits | 212,635 | 40.9 | 40.7 | 0.0 | 0.6 | 0.0 | 1.2 | 0.0 | 0.6 | 0.0 | 0.6 | 0.0 | 0.2 | 4.6 | 1.5 | 2.5 | 6.4 | 0.0 | 0.2 |
| crc | 109,875 | 71.9 | 1.5 | 0.0 | 0.0 | 0.0 | 3.8 | 0.0 | 0.0 | 0.0 | 0.1 | 0.0 | 0.1 | 9.5 | 13.1 | 0.0 | 0.0 | 0.0 | 0.0 |
| hash | 462,598 | 18.6 | 46.4 | 0.0 | 0.3 | 0.0 | 4.5 | 0.0 | 0.9 | 0.0 | 0.5 | 0.0 | 0.8 | 3.0 | 5.2 | 4.2 | 15.7 | 0.0 | 0.0 |
| interp | 223,060 | 36.7 | 17.6 | 0.1 | 0.1 | 0.0 | 12.0 | 0.0 | 5.0 | 0.0 | 2.5 | 0.0 | 0.1 | 19.3 | 3.7 | 0.6 | 2.1 | 0.0 | 0.3 |
| lexer | 426,779 | 13.3 | 65.1 | 0.0 | 1.1 | 0.0 | 1.7 | 0.0 | 0.7 | 0.0 | 0.5 | 0.0 | 0.5 | 2.2 | 1.7 | 2.5 | 10.6 | 0.0 | 0.1 |
| list | 182,220 | 53.5 | 32.0 | 0.0 | 0.0 | 0.0 | 0.1 | 0.0 | 0.1 | 0.0 | 2.5 | 0.0 | 0.0 | 4.8 | 6.9 | 0.0 | 0.0 | 0.0 | 0.0 |
| matmul | 127,927 | 65.8 | 32.7 | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 | 0.0 | 0.1 | 0.0 | 0.0 | 0.3 | 0.7 | 0.1 | 0.2 | 0.0 | 0.0 |
| sort | 541,230 | 9.6 | 85.6 | 0.0 | 0.3 | 0.0 | 0.9 | 0.0 | 0.4 | 0.0 | 0.1 | 0.0 | 0.3 | 1.7 | 0.8 | 0.1 | 0.3 | 0.0 | 0.0 |
| strings | 383,976 | 18.5 | 67.4 | 0.0 | 0.1 | 0.0 | 1.3 | 0.0 | 0.8 | 0.0 | 0.5 | 0.0 | 0.2 | 1.9 | 3.0 | 1.4 | 4.7 | 0.0 | 0.1 |
| tree | 748,010 | 4.9 | 78.6 | 0.0 | 0.2 | 0.0 | 1.9 | 0.0 | 0.9 | 0.0 | 0.8 | 0.0 | 0.3 | 6.6 | 3.8 | 0.3 | 1.5 | 0.0 | 0.1 |
