# Larawag-IFU

Larawag-IFU is the instruction fetch unit of a 64-bit RISC-V (RV64GC) out-of-order server core.
It predicts fetch blocks, fetches and decodes them, and hands up to eight micro-ops per cycle to
rename through one valid/ready interface. It is written in Verilog-2005 for ASAP7 at 400 MHz and
is instantiated once per core, with only the hart ID differing.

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

## Features

These work and are tested:

- Decoupled prediction and fetch through a 48-entry fetch target queue, with Branch, After and
  At redirects, decode redirects, trace name-mismatch repairs, ordered commit and training.
- A two-stage predictor: next-PC select with a 64-entry micro-BTB (a taken branch costs no
  bubble, and back-to-back trace blocks none either), then a 4,096-entry 4-way main BTB with a
  512-entry indirect target table, a TAGE predictor (bimodal base and six tagged tables, three
  predictions per block) and a 32-entry return stack with a 64-entry speculative buffer and a
  checkpoint in every FTQ entry. P1 overrides the micro-BTB with one bubble. A block applies
  up to three pushes of embedded calls and its exit's action, the micro-BTB carries each block's
  return-stack summary, and history folds and the return stack are repaired exactly at every
  slot on every redirect.
- A 512-line, 8-way trace cache of eight micro-ops per line from up to three basic blocks, with
  direct jumps and calls embedded, two paths per start address, partial hits up to the first
  diverging branch, a second path built for a start whose stored path keeps disagreeing, one
  tag RAM per way so that a tag write never refuses a lookup, a fill unit that builds lines from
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
- Eight RV64GC decoders on the I-cache path and eight on the trace path, a 32-entry micro-op
  queue, and the control register, hart ID and nineteen performance counters, each counting a
  registered event on a split 64-bit counter.

The port-level specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`,
the review of the plan `doc/design_review.rst`, the test plan `doc/test_plan.rst` and the
protocol models `doc/model_results.rst`. Software sees the registers through `sw/lfe_regs.h`.
The tools that run each step are listed in `tools/README.rst`.

## Building and testing

The test command, which `.ci/run` calls after installing the cross compiler and Spike, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the shipped build), `test` (the unit testbenches of
the FTQ, next-PC select, return stack, I-cache, predecode, predictor and trace cache, a compile
of `sw/lfe_regs.h` against the register map and the specification's register table, and the
top-level golden-stream tests in Verilator and in the second simulator, with the trace-cache
runs, a `TC_DISABLE` toggle variant of every directed run and the short forms of the integer
kernel suite), `elab` (the whole design read by synthesis, refusing latches, loops, undriven and
multiply driven nets), `mutants` (the planted-fault table, deliberate test bugs each run on a
copy of the RTL) and `formal` (the SymbiYosys proofs of FTQ ordering, trace-line invalidation
in the fill unit and the trace cache, and return-stack repair, listed in the test plan's
"Proofs"). Each Verilator build uses `VL_JOBS` threads (4 by default), so a shared machine can
pass `VL_JOBS=2`.

Outside CI:

- `make measure` runs the measurements and prints where the cycles of each run go (the test
  plan's "Cycle accounting"), and `make suite-bound` works out from each kernel's Spike log what
  its own branches allow.
- `make synth` synthesizes and times the whole design at the slow corner.
- `make pnr` lays out the units one by one in the stock OpenROAD flow (`syn/config.mk`,
  `syn/lfe_unit.sdc`), and `make pnr-UNIT` one of them. By default it builds the seven units
  listed under the layout results below.
- `make eqcheck` proves every unit's synthesized netlist, the top with its units as black
  boxes, and every routed netlist equal to the RTL.
- `make gate-sim` runs the `loops` program on the synthesized netlist from a random two-state
  start, and checks from X that every control output is known after reset.
- `make model` runs the protocol models, and `make mutants-equiv` the equivalence proofs of the
  planted faults that no test can catch.

The golden stream comes from Spike, installed from PyPI as `spike==0.0.5.dev20`, run with
`--log-commits` on programs in `dv/tests/cases/` built with Debian's `gcc-riscv64-unknown-elf`.
Spike also needs Debian's `device-tree-compiler`.

## Measured results

Measured by `make measure` under the specification's measurement conditions (rename always
ready, branch resolution 10 cycles and commit 20 cycles after delivery, L2 and walk latency 20).
Bandwidth is committed correct-path micro-ops over the cycles from the first redirect to the
last commit, over the whole run. A redirect counts as a trace hit when its first micro-op is
written from the trace cache.

The integer kernel suite (the test plan's "Integer kernel suite", 0.6 to 1.0 million
instructions each):

| Kernel | Micro-ops per cycle | With `TC_DISABLE` | Ratio | Back-end recovery, % of cycles | Partial-hit truncation, % of cycles |
| --- | --- | --- | --- | --- | --- |
| list | 3.185 | 2.981 | 1.07 | 20.0 | 61.1 |
| matmul | 4.961 | 2.975 | 1.67 | 25.3 | 2.8 |
| lexer | 1.467 | 1.269 | 1.16 | 62.8 | 0.6 |
| crc | 5.263 | 2.814 | 1.87 | 1.0 | 22.5 |
| sort | 1.049 | 0.883 | 1.19 | 84.5 | 3.6 |
| strings | 1.706 | 1.336 | 1.28 | 65.2 | 4.9 |
| hash | 1.768 | 1.738 | 1.02 | 47.4 | 8.6 |
| interp | 3.033 | 2.595 | 1.17 | 24.3 | 3.0 |
| tree | 1.079 | 0.896 | 1.20 | 75.9 | 3.2 |
| bits | 2.649 | 2.471 | 1.07 | 32.3 | 32.8 |
| suite total | 1.987 | 1.662 | 1.20 | | |

The feature programs, short tests rather than kernels:

| Program | Micro-ops per cycle | With `TC_DISABLE` | Ratio |
| --- | --- | --- | --- |
| callloop | 1.577 | 1.546 | 1.02 |
| loops | 1.127 | 0.940 | 1.20 |
| recursion | 2.115 | 1.835 | 1.15 |
| rvc | 1.394 | 1.609 | 0.87 |
| switch | 0.532 | 0.441 | 1.21 |

`make measure` prints the full accounting of every run. Over the suite, no lookup is refused,
the BTB drops no training update, and P1 overrides cost 0 to 12 % of the cycles. Every redirect
served from the I-cache delivered its first micro-op in 8 cycles, and every one of the 122,763
served from the trace cache in 5.

`make synth` synthesizes the whole design with the ASAP7 standard cells and fakeram macros at
the slow corner, with a 2.5 ns clock and every port given a fifth of the period
(`syn/lfe_top.sdc`). It gives 775,988 cells (130,511 registers) and 204,492 um2 with the
macros, and misses 2.5 ns by 306 ps on the netlist with an ideal clock (161 failing endpoints,
7.8 ns of total negative slack) and by 5 ps in synthesis's estimate with layout wires.

`make pnr` lays out seven of the eleven units, each alone with its ports given a fifth of the
period (`syn/lfe_unit.sdc`), on the RTL before this round's changes to the counters, the
I-cache, the ITLB, predecode and the fill unit. Every one is routed with no DRC or antenna
violation and meets setup at the slow corner and hold at the fast corner. `make eqcheck`
proved each unit's synthesized netlist, the top with its units as black boxes and each routed
netlist equal to that RTL.

| Unit | Cells | Setup slack, slow (ps) | Hold slack, fast (ps) | Core (um2) | Utilization | Macros |
| --- | --- | --- | --- | --- | --- | --- |
| lfe_regs | 5,778 | 256.7 | 35.9 | 1,742 | 48.9 % | 0 |
| lfe_decode | 3,420 | 374.1 | 70.0 | 1,855 | 13.9 % | 0 |
| lfe_fseq | 9,754 | 430.9 | 21.5 | 4,458 | 37.2 % | 0 |
| lfe_predecode | 13,694 | 190.5 | 27.8 | 3,512 | 51.0 % | 0 |
| lfe_itlb | 28,260 | 291.2 | 31.1 | 8,587 | 48.9 % | 0 |
| lfe_tfill | 41,235 | 231.4 | 23.4 | 13,517 | 55.7 % | 0 |
| lfe_icache | 32,334 | 372.2 | 35.6 | 65,834 | 46.6 % | 16 |

| Target (specification) | Figure | Result | Measured by |
| --- | --- | --- | --- |
| Redirect to first micro-op, I-cache hit | at most 8 cycles | met, 8 at most | `make measure` |
| Redirect to first micro-op, trace hit | at most 5 cycles | met, 5 at most | `make measure` |
| Correct-path micro-ops per cycle | at least 4.5 on every kernel | met on crc and matmul, missed on eight kernels (1.049 at worst, suite total 1.987) | `make measure` |
| Bandwidth over `TC_DISABLE` | at least 1.4 times on every kernel | met on crc and matmul, missed on eight kernels (1.02 at worst, suite total 1.20) | `make measure` |
| Stage logic at the slow corner | 2.5 ns | missed by 306 ps on the netlist with an ideal clock, by 5 ps in synthesis's estimate with layout wires | `make synth` |
| Layout at 2.5 ns | every unit | met on the seven units laid out, the other four not laid out | `make pnr` |

Five kernels cannot reach 4.5 micro-ops per cycle under the fixed conditions whatever the front
end does, by the arithmetic of `make suite-bound` on their own branches (the `risk-*` lines
below).

## Known issues

Each line names the test, run or target that shows the issue, then the reason.

- `flow`: the coverage target is not built, so line and branch coverage is not measured and the test plan's cover points are not collected in one report.
- `target-bandwidth`: the 4.5 micro-ops per cycle target is met on crc (5.263) and matmul (4.961) and missed on the other eight kernels (worst 1.049 on sort, suite total 1.987) in the first round of changes on the suite; back-end misprediction recovery takes 20 to 85 % of the cycles of those eight, and partial-hit truncation takes 61 % of list's cycles and 33 % of bits' (`make measure`, cycle accounting).
- `target-ratio`: the 1.4 times bandwidth over `TC_DISABLE` is met on crc (1.87) and matmul (1.67) and missed on the other eight kernels (worst 1.02 on hash, suite total 1.20), because both modes lose the same misprediction cycles and list, bits and hash lose most of their trace-cache gain to partial hits (`make measure`).
- `target-timing`: `make synth` misses 2.5 ns at the slow corner by 306 ps on the netlist (ideal clock) and 5 ps in the layout estimate; the worst paths are P1's BTB transfers through the trace selection into the trace cache's read stop (-306 ps, 59 levels), the prefetch take cycle from the FTQ's prefetch pointer through the second ITLB port to the I-cache probe-tag address (-105 ps) and the FTQ's fetch pointer to its prefetch pointer (-54 ps); the counter, return-stack and commit-port paths that failed before are closed.
- `second-path-loop`: on list's search loop, whose body is one block, the predicted path through the back edge is never built, because the second-path rule forces a single miss and the fill unit closes the new line at that block's end when the next block hits; the start keeps two lines that both end at the loop branch, so about 3,800 of 4,600 selections at that start are partial hits of 4 micro-ops instead of full hits of 6 (`measure_list`).
- `switch-dispatch-return`: 160 of the 309 back-end redirects of `measure_switch` come from its dispatch `jr t0`, which the RISC-V hint rules make a return (`rs1` is `x5`), so P1 predicts it from an empty or stale return stack; the ITT learns mispredicted returns, but P1 takes every return's target from the return stack.
- `tc_callloop_tcoff`: the hot phase of `tccall` takes 381 P1 overrides against its limit of 103, because with `TC_DISABLE` set the loop that calls one leaf function twice in a row overrides about once per iteration with a P1 block that misses one or both calls; its 32-byte window holds six transfers, more than the four that the main BTB keeps for a window, which is the probable cause and is not proven.
- `bpu-embedded_calls`: the run never holds 64 or more live return-stack pushes (it stays below 33), so its cover for a repair with a full speculative buffer fails; every history and return-stack check of the run passes.
- `itt_trace_exits`: this predictor-testbench case is not in the run list, because every seed tried puts two indirect-jump contexts in one ITT row, so the trace-exit target limit cannot be judged until its program avoids row sharing.
- `formal-bound`: the redirect bound is not proved, because it spans every unit from next-PC select to the micro-op queue, beyond the proof tools at any size the design allows; it is checked on every redirect of the top-level runs instead.
- `pnr-large-units`: `lfe_uopq`, `lfe_tcache`, `lfe_ftq` and `lfe_npc` are not laid out, because a 32,000-cell unit took 30 minutes on the shared machine; the `lfe_npc` floorplan has never been run, and the `lfe_tcache` one was run before the tag array became one RAM per way.
- `gate-sim-obs`: the gate-level golden-stream run leaves out the history and return-stack checks, because their observation points read nets inside the units that the synthesized netlist does not keep.
- `synth-slew`: synthesis leaves 6,634 nets over the maximum slew and 161 over the maximum capacitance, mostly mid-fan-out logic nets and the unbuffered reset, which are left to the layout's repair.
- `sim2-measure-figures`: `measure_loops` gives 1.031 micro-ops per cycle in the second simulator and 1.125 in Verilator under the same conditions, because state that reset leaves unset (predictor and trace payloads) starts differently; this changes performance only.
- `risk-lexer`: the tokenizer's branches on random source-like text leave 24.8 mispredictions per 1,000 micro-ops (20.2 conditional, 4.7 indirect) under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.54 + 15 x 24.8 + 0.9 = 506 cycles (at most 1.98 per cycle), and 645 cycles in chicken-bit mode (1.28 times).
- `risk-sort`: quicksort of random keys mispredicts 43.8 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.69 + 15 x 43.8 + 0.3 = 787 cycles (at most 1.27 per cycle), and 996 cycles in chicken-bit mode (1.26 times).
- `risk-strings`: the parser's byte loops over random keys and values mispredict 19.0 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.64 + 15 x 19.0 + 0.6 = 416 cycles (at most 2.40 per cycle).
- `risk-hash`: hashing and comparing random words mispredicts 11.3 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.70 + 15 x 11.3 + 0.4 = 300 cycles (at most 3.33 per cycle), and 409 cycles in chicken-bit mode (1.36 times).
- `risk-tree`: walks of a random search tree mispredict 35.9 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 6.63 + 15 x 35.9 + 1.4 = 690 cycles (at most 1.45 per cycle), and 920 cycles in chicken-bit mode (1.33 times).
