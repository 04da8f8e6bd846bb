#include "common.h"

  TEST_START fail_trap

  // OUTER LOOP, 24 ROUNDS
  li s0, 24
  li s1, 0
  li s2, 0x1234
outer:
  // inner loop of 16, taken 15 times
  li t0, 16
inner:
  addi s1, s1, 3
  xor s1, s1, t0
  addi t0, t0, -1
  bnez t0, inner

  // branch taken one round in eight
  andi t1, s0, 7
  bnez t1, skip_rare
  addi s1, s1, 100
  slli s1, s1, 1
skip_rare:

  // LFSR-driven branch, close to random
  srli t2, s2, 1
  andi t3, s2, 1
  beqz t3, lfsr_even
  li t4, 0xb400
  xor t2, t2, t4
lfsr_even:
  mv s2, t2
  andi t3, s2, 4
  beqz t3, lfsr_skip
  addi s1, s1, 7
lfsr_skip:

  // short loop of 3, mostly not taken exit
  li t0, 3
short:
  addi t0, t0, -1
  bgtz t0, short

  // forward branch that is never taken
  bltz s0, never

  addi s0, s0, -1
  bnez s0, outer

  // COUNTED LOOP WITH TWO EXITS
  li t0, 0
  li t1, 200
two_exit:
  addi t0, t0, 1
  andi t2, t0, 63
  beqz t2, two_exit_mid
  blt t0, t1, two_exit
  j two_exit_done
two_exit_mid:
  addi s1, s1, 1
  j two_exit
two_exit_done:

  TEST_EXIT 0

never:
  TEST_EXIT 3

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
