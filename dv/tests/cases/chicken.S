#include "common.h"

#define ITERATIONS 500
#define LFSR_SEED  0x1d2b
#define LFSR_TAPS  0xb400

  TEST_START fail_trap

  la sp, stack_top
  li s0, ITERATIONS
  li s1, 0
  li s2, LFSR_SEED
  li s3, LFSR_TAPS

  // HOT LOOP OF TRACE LINES
  // Biased branches, leaf calls and a short inner loop keep a few dozen lines hitting, so
  // that every TC_DISABLE change finds lines in use and fills going on.
hot_loop:
  andi t0, s2, 1
  srli s2, s2, 1
  neg t0, t0
  and t0, t0, s3
  xor s2, s2, t0
  andi t1, s2, 0xf
  bnez t1, 1f
  addi s1, s1, 9
1:
  call leaf_a
  li t2, 4
2:
  addi s1, s1, 1
  xor s1, s1, t2
  addi t2, t2, -1
  bnez t2, 2b
  call leaf_b
  andi t1, s2, 3
  beqz t1, 3f
  xori s1, s1, 0x66
3:
  addi s0, s0, -1
  bnez s0, hot_loop

  beqz s1, fail_trap
  TEST_EXIT 0

leaf_a:
  addi s1, s1, 5
  slli t3, s1, 2
  xor s1, s1, t3
  ret

leaf_b:
  srli t3, s1, 3
  add s1, s1, t3
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 256
stack_top:

  TOHOST_SECTION
