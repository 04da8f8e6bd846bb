#include "common.h"

#define ROUNDS    10
#define DEPTH     56
#define LFSR_SEED 0x3c5a
#define LFSR_TAPS 0xb400

  TEST_START fail_trap

  la sp, stack_top
  li s0, ROUNDS
  li s1, 0
  li s2, LFSR_SEED
  li s3, LFSR_TAPS

  // DEEP RECURSION WITH A RANDOM BRANCH AT EVERY LEVEL
  // Every level steps an LFSR and branches on one of its bits on the way down and on the
  // way up, so branches deep in the chain are mispredicted while many calls are in flight.
round_loop:
  li a0, DEPTH
  call descend
  addi s0, s0, -1
  bnez s0, round_loop

  beqz s1, fail_trap
  TEST_EXIT 0

descend:
  andi t0, s2, 1
  srli s2, s2, 1
  neg t0, t0
  and t0, t0, s3
  xor s2, s2, t0
  andi t1, s2, 1
  beqz t1, 1f
  addi s1, s1, 3
1:
  addi a0, a0, -1
  beqz a0, 3f
  addi sp, sp, -16
  sd ra, 8(sp)
  call descend
  ld ra, 8(sp)
  addi sp, sp, 16
  andi t1, s2, 2
  beqz t1, 2f
  xori s1, s1, 0x15
2:
  addi s1, s1, 1
3:
  addi a0, a0, 1
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 2048
stack_top:

  TOHOST_SECTION
