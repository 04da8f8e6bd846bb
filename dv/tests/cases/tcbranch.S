#include "common.h"

#define ITERATIONS 600
#define LFSR_SEED  0xace1
#define LFSR_TAPS  0xb400

  TEST_START fail_trap

  li s0, ITERATIONS
  li s1, LFSR_SEED
  li s2, 0
  li s3, LFSR_TAPS

  // BRANCH LOOP
  // Each pass builds trace lines that hold three conditional branches before the call: the
  // first never taken, the second random, the third taken one time in eight. A line built
  // on one outcome of the second branch is only partly right for the next pass. The three
  // branches share a 32-byte window, so that they also share an FTQ entry.
branch_loop:
  andi t0, s1, 1
  srli s1, s1, 1
  neg t0, t0
  and t0, t0, s3
  xor s1, s1, t0

  andi t1, s1, 1
  andi t2, s1, 0x70
  .balign 32
  bltz s0, fail_trap
  beqz t1, 1f
  addi s2, s2, 3
1:
  beqz t2, 2f
  addi s2, s2, 1
2:
  call leaf
  addi s0, s0, -1
  bnez s0, branch_loop

  TEST_EXIT 0

// A direct call and a return each end a trace line.
leaf:
  addi s2, s2, 2
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
