# Larawag-IFU

Larawag-IFU is the instruction fetch unit of a 64-bit RISC-V (RV64GC) out-of-order server core.
It predicts fetch blocks, fetches and decodes them, and hands up to eight micro-ops per cycle to
rename through one valid/ready interface. It is written in Verilog-2005 for ASAP7 at 400 MHz and
is instantiated once per core, with only the hart ID differing.

```
 redirect, commit, context, fence.i, sfence.vma              register port
        |                                                        |
   +----v------------------------+      +-----------+        +---v----+
   | P0  next-PC select, uBTB    |----->|  FTQ (48) |        |  regs  |
   | P1  block formation         |      +-----+-----+        +--------+
   +-----------------------------+            |
                                        F0    v                     page walker
                                  +-----------------------+    +--------------+
                                  | fetch sequencer, ITLB |<-->| req / resp   |
                                  +-----------+-----------+    +--------------+
                                        F1    v                     L2
                                  +-----------------------+    +--------------+
                                  | I-cache 64 KB, 4 fill |<-->| AXI4 256-bit |
                                  | buffers, invalidation |<---| invalidate   |
                                  +-----------+-----------+    +--------------+
                                        F2    v
                                  +-----------------------+
                                  | predecode, RVC, check |--- decode redirect to FTQ
                                  +-----------+-----------+
                                        F3    v
                                  +-----------------------+
                                  | 8 decoders, uop queue |---> rename, 8 lanes
                                  +-----------------------+
```

## Features

These work and are tested:

- Decoupled prediction and fetch through a 48-entry fetch target queue, with Branch, After and
  At redirects, decode redirects, ordered commit and a training read-out.
- Next-PC select with a 64-entry fully associative micro-BTB (a taken branch costs no bubble)
  and a taken-path global history ring that is repaired on every redirect.
- A 48-entry fully associative ITLB for Sv39 and Sv48 with 4 KB, 2 MB, 1 GB and 512 GB pages,
  ASIDs and global pages, permission checks, one walk in flight, and sfence.vma by address and
  ASID.
- A 64 KB 4-way non-blocking I-cache on ASAP7 fakeram macros, with four fill buffers on an AXI4
  256-bit read master, critical-half forwarding, error fills turned into access faults, L2
  invalidation and fence.i.
- Predecode with RVC expansion, instructions straddling windows, lines and pages (with the
  upper-half fault flag), and a check of every predicted block.
- Eight RV64GC decoders with illegal-instruction tagging, a 32-entry micro-op queue, and the
  control register, hart ID and performance counters.

The trace cache and its fill unit, the main BTB, TAGE, the return-address stack, and I-cache
prefetch are not built yet (see the known issues).

The port-level specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`,
and the review of the plan `doc/design_review.rst`. Software sees the registers through
`sw/lfe_regs.h`. The tools that run each step are listed in `tools/README.rst`.

## Building and testing

The test command, which `.ci/run` calls after installing the cross compiler and Spike, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the shipped build), `test` (unit testbenches, the
top-level golden-stream tests in Verilator and in the second simulator), `elab` (the whole design
read by synthesis, refusing latches, loops, undriven and multiply driven nets) and `mutants` (the
planted-fault table of the units whose tests pass). `make measure` runs the measurements and
`make model` the protocol models, neither of them in CI.

The golden stream comes from Spike, installed from PyPI as `spike==0.0.5.dev20`, run with
`--log-commits` on programs in `dv/tests/cases/` built with Debian's `gcc-riscv64-unknown-elf`.
Spike also needs Debian's `device-tree-compiler`.

## Measured results

Measured by `make measure` under the specification's measurement conditions (rename always
ready, branch resolution 10 cycles and commit 20 cycles after delivery, L2 and walk latency 20).

| Kernel | Micro-ops per cycle | With `TC_DISABLE` | Ratio | I-cache-hit redirects | Cycles to first micro-op (mean, max) |
| --- | --- | --- | --- | --- | --- |
| callloop | 0.390 | 0.390 | 1.00 | 355 | 8.00, 8 |
| loops | 0.716 | 0.716 | 1.00 | 138 | 8.00, 8 |
| recursion | 1.579 | 1.579 | 1.00 | 41 | 8.00, 8 |
| rvc | 1.624 | 1.624 | 1.00 | 10 | 8.00, 8 |
| switch | 0.462 | 0.462 | 1.00 | 279 | 8.00, 8 |

| Target (specification) | Figure | Result |
| --- | --- | --- |
| Redirect to first micro-op, I-cache hit | at most 8 cycles | met, 8 at most |
| Redirect to first micro-op, trace hit | at most 5 cycles | not measurable, no trace cache |
| Correct-path micro-ops per cycle | at least 4.5 | missed, 1.624 at best |
| Bandwidth over `TC_DISABLE` | at least 1.4 times | missed, 1.00 |

The kernels are short (500 to 3,100 instructions), so cold misses and micro-BTB training weigh
heavily in these figures. Stage timing at the slow corner has not been measured, because
synthesis and layout (`make synth`, `make pnr`) are not built yet.

## Known issues

Each line names the test, run or target that shows the issue, then the reason.

- `features`: the trace cache and its fill unit, the main BTB with its indirect target table, TAGE, the return-address stack and I-cache prefetch are not built yet; their rules are fixed in `doc/architecture.rst` and their cases are planned in `doc/test_plan.rst`.
- `flow`: the formal proofs, the coverage target, `make synth` and `make pnr` are not built yet, so no stage timing has been measured against the 2.5 ns figure.
- `target-bandwidth`: the 4.5 micro-ops per cycle target is missed on every kernel, because the trace cache, main BTB, TAGE and return stack are not built and the micro-BTB alone predicts.
- `target-ratio`: the 1.4 times bandwidth over `TC_DISABLE` is missed, because the chicken bit changes nothing until the trace cache is built.
- `target-trace-hit`: the 5-cycle redirect limit on a trace-cache hit is not measurable until the trace cache is built.
- `ras-check`: the return stack and its observation point are not built, so the testbench's return-stack comparison is compiled out (define `LFE_TB_RAS_OBS` to enable it).
- `sv48-stale-walk`: no test yet drives an sfence.vma by address during a Sv48 walk with the page remapped, so a fault in the Sv48 half of the stale-walk compare would go unseen (the Sv39 half is covered by `sfence_remap`).
- `mutant-15`: the planted fault on the reset value of the predecode group's trace-source valid bit survives, because the sideband has no consumer until the trace fill unit is built; an equivalence proof of the used outputs with eqy did not finish within 10 minutes.
- `mutant-16`: the same for the reset value of the group's unfit bit.
