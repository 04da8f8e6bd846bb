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
  checkpoint in every FTQ entry. P1 overrides the micro-BTB with one bubble. History folds
  and the return stack are repaired exactly on every redirect.
- A 512-line, 8-way trace cache of eight micro-ops per line from up to three basic blocks, two
  paths per start address, partial hits up to the first diverging branch, a fill unit that
  builds lines from the decoded I-cache stream, and kills on I-cache replacement, L2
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
  queue, and the control register, hart ID and nineteen performance counters.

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
the FTQ, next-PC select, I-cache, predecode, predictor and trace cache, and the top-level
golden-stream tests in Verilator and in the second simulator, with the trace-cache runs and a
`TC_DISABLE` toggle variant of every directed run), `elab` (the whole design read by synthesis,
refusing latches, loops, undriven and multiply driven nets) and `mutants` (the planted-fault table
of the units whose tests pass). Outside CI, `make measure` runs the measurements and prints where
the cycles of each run go (the test plan's "Cycle accounting"), `make synth` synthesizes and times
the whole design at the slow corner (about 3 minutes), `make model` runs the protocol models and
`make mutants-equiv` the equivalence proofs of the planted faults that no test can catch.

The golden stream comes from Spike, installed from PyPI as `spike==0.0.5.dev20`, run with
`--log-commits` on programs in `dv/tests/cases/` built with Debian's `gcc-riscv64-unknown-elf`.
Spike also needs Debian's `device-tree-compiler`.

## Measured results

Measured by `make measure` under the specification's measurement conditions (rename always
ready, branch resolution 10 cycles and commit 20 cycles after delivery, L2 and walk latency 20).
A redirect counts as a trace hit when its first micro-op is written from the trace cache.

| Kernel | Micro-ops per cycle | With `TC_DISABLE` | Ratio | I-cache-hit redirects (mean, max cycles) | Trace-hit redirects (mean, max cycles) |
| --- | --- | --- | --- | --- | --- |
| callloop | 1.570 | 1.506 | 1.04 | 9 (8.00, 8) | 9 (5.00, 5) |
| loops | 1.125 | 0.940 | 1.20 | 12 (8.00, 8) | 64 (5.00, 5) |
| recursion | 2.120 | 1.799 | 1.18 | 12 (8.00, 8) | 16 (5.00, 5) |
| rvc | 1.382 | 1.607 | 0.86 | 8 (8.00, 8) | 7 (5.00, 5) |
| switch | 0.538 | 0.443 | 1.21 | 5 (8.00, 8) | 2 (5.00, 5) |

`make synth` synthesizes the whole design with the ASAP7 standard cells and fakeram macros at
the slow corner, with a 2.5 ns clock and every port given a fifth of the period
(`syn/lfe_top.sdc`). It gives 640,437 cells (110,517 registers) and 179,983 um2 with the macros.

| Target (specification) | Figure | Result | Measured by |
| --- | --- | --- | --- |
| Redirect to first micro-op, I-cache hit | at most 8 cycles | met, 8 at most | `make measure` |
| Redirect to first micro-op, trace hit | at most 5 cycles | met, 5 at most | `make measure` |
| Correct-path micro-ops per cycle | at least 4.5 | missed, 2.120 at best, 0.538 at worst | `make measure` |
| Bandwidth over `TC_DISABLE` | at least 1.4 times | missed, 1.21 at best, 0.86 at worst | `make measure` |
| Stage logic at the slow corner | 2.5 ns | missed by 352 ps on the netlist with an ideal clock, by 56 ps in synthesis's estimate with layout wires | `make synth` |

The kernels are short (420 to 3,100 instructions), so cold misses and predictor training weigh
heavily in the bandwidth figures. A profile of these runs shows the front end bound by
prediction: the FTQ holds no unfetched entry in 78 to 91 % of cycles on four kernels, each
misprediction costs about 15 cycles, and lines end after every call and `jalr`, so call-heavy
code gets blocks of two micro-ops. No layout has been run (`make pnr` is not built).

## Known issues

Each line names the test, run or target that shows the issue, then the reason.

- `flow`: the formal proofs, the coverage target and `make pnr` are not built, so nothing is proved in SymbiYosys, line and branch coverage is not measured, and no layout has been run.
- `target-bandwidth`: the 4.5 micro-ops per cycle target is missed on every kernel after two attempts (best 2.120 on recursion, worst 0.538 on switch), because prediction limits the front end: one block per cycle, short trace lines that end after every call and `jalr`, about 15 cycles per misprediction, and short kernels dominated by cold misses and training.
- `target-ratio`: the 1.4 times bandwidth over `TC_DISABLE` is missed after two attempts (best 1.21, worst 0.86 on rvc), because trace blocks are short, half of the trace hits on loops are partial, and tag read-modify-writes refuse up to 13 % of lookups on rvc.
- `target-timing`: `make synth` misses 2.5 ns at the slow corner after two attempts by 352 ps (netlist, ideal clock); the worst paths are the AXI `arready` input to the 64-bit prefetch counter (-352 ps with a 500 ps input budget), the return stack's depth to its top register (-300 ps), the commit port to the return stack through the FTQ (-240 ps), `m_uop_ready` to the micro-op counter (-258 ps) and the ITLB walker handshake to its counter (-173 ps).
- `btb-training-drops`: the main BTB drops 17 to 38 % of its training updates when a block commits every cycle (seen in `test-bpu`); the specification sets no bound, and this costs prediction accuracy only.
- `itt-recursion-miss`: on recursion the indirect target table never hits the trace block that ends in the indirect call at 0x8000009c although it was trained with that target; the micro-BTB's correction hides most of the cost, and the cause is not found.
- `tfill-trace-repair`: a back-end repair inside a trace block delivered after the open fill line drops that line although it is correct, because the fill unit does not see trace deliveries; this costs fills only.
- `tc_callloop_tcoff`: the hot phase of `tccall` takes 236 P1 overrides against its limit of 129, because with `TC_DISABLE` set the loop that calls one leaf function twice in a row overrides about once per iteration with a P1 block that misses one or both calls, and its 32-byte window holds six transfers, more than the four that the main BTB keeps for a window, where the highest end leaves first.
- `mutant-19`: the planted fault that freezes the ITT's write-buffer tail survives `test-bpu`, because no test checks the ITT's targets and a wrong target costs only a misprediction.
- `mutant-21`: the planted fault that inverts TAGE's counter saturation on a not-taken update survives `test-bpu`, whose learning thresholds are loose enough to pass with weaker counters.
- `mutant-29`: the planted fault that stops TAGE's useful bits from clearing at reset survives `test-bpu`, because useful bits change only which entry is replaced.
- `risk-lexer`: the tokenizer's branches on random source-like text leave 24.8 mispredictions per 1,000 micro-ops (20.2 conditional, 4.7 indirect) under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.54 + 15 x 24.8 + 0.9 = 506 cycles (at most 1.98 per cycle), and 645 cycles in chicken-bit mode (1.28 times).
- `risk-sort`: quicksort of random keys mispredicts 43.8 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.69 + 15 x 43.8 + 0.3 = 787 cycles (at most 1.27 per cycle), and 996 cycles in chicken-bit mode (1.26 times).
- `risk-strings`: the parser's byte loops over random keys and values mispredict 19.0 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.64 + 15 x 19.0 + 0.6 = 416 cycles (at most 2.40 per cycle).
- `risk-hash`: hashing and comparing random words mispredicts 11.3 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 7.70 + 15 x 11.3 + 0.4 = 300 cycles (at most 3.33 per cycle), and 409 cycles in chicken-bit mode (1.36 times).
- `risk-tree`: walks of a random search tree mispredict 35.9 conditional branches per 1,000 micro-ops under a model predictor stronger than the block's, so 1,000 micro-ops take at least 1000 / 6.63 + 15 x 35.9 + 1.4 = 690 cycles (at most 1.45 per cycle), and 920 cycles in chicken-bit mode (1.33 times).
