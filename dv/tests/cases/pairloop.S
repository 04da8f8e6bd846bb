#include "common.h"

  TEST_START fail_trap

  li s0, 1600
  li s1, 0
  li s2, 0x1234

  // TWO LINES OF EIGHT
  // Fifteen ALU instructions and the loop branch, all 32-bit, fill two trace lines of eight
  // micro-ops each. Neither line calls or returns, so the two pair on every pass.
  .option norvc
pair_loop:
  addi s1, s1, 1
  xori s1, s1, 0x15
  slli t0, s1, 3
  srli t1, s1, 5
  add s1, s1, t0
  sub s1, s1, t1
  bltz s0, fail_trap
  andi t2, s1, 0x3f
  or s1, s1, t2
  addi t0, t0, 7
  xor s1, s1, t0
  srli t1, s1, 2
  add s1, s1, t1
  andi s1, s1, 0x7ff
  addi s0, s0, -1
  bnez s0, pair_loop

  // A LINE ENDED BY A JUMP, AND A LINE WITH A BRANCH THAT CHANGES
  // The first line ends at its third transfer, the embedded jumps, and the second line holds
  // a branch taken one pass in four, so the pair's second block changes its exit.
  li s0, 800
jump_loop:
  addi s1, s1, 3
  j jump_1
  .balign 32
jump_1:
  xori s1, s1, 0x2a
  j jump_2
  .balign 16
jump_2:
  add s1, s1, s2
  bgez s0, jump_3
  j fail_trap
jump_3:
  andi t0, s0, 3
  addi s2, s2, 5
  bnez t0, jump_skip
  xori s2, s2, 0x55
jump_skip:
  slli t1, s2, 1
  xor s1, s1, t1
  addi s0, s0, -1
  bnez s0, jump_loop
  .option rvc

  bltz s1, fail_trap
  TEST_EXIT 0

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
