#include "common.h"

#define ITERATIONS 320
#define LFSR_SEED  0x5a17
#define LFSR_TAPS  0xb400

  TEST_START fail_trap

  li s0, ITERATIONS
  li s1, 0
  li s2, LFSR_SEED
  li s3, LFSR_TAPS

  // CELLS ENDING IN A RARELY TAKEN BRANCH
  // Every cell fills one 32-byte window and ends with a conditional branch, so a window
  // block ends with it predicted not taken, and the next cell can be a stored line. Each
  // branch is taken about one time in eight on LFSR bits and goes to code that rejoins at
  // the next cell, so a line that took in the taken path delivers the wrong micro-ops on a
  // later pass. Neighbouring cells sit in different halves of a 64-byte line, so an
  // invalidation can kill the line of one cell and leave the next.
cell_loop:
  andi t0, s2, 1
  srli s2, s2, 1
  neg t0, t0
  and t0, t0, s3
  xor s2, s2, t0
  andi t1, s2, 7
  andi t2, s2, 0x38
  andi t3, s2, 0x1c0
  srli t0, s2, 9
  andi t5, t0, 7
  andi t6, s2, 0x70
  srli t0, s2, 5
  andi a1, t0, 0xe

  .option norvc
  .balign 32
cell_0:
  addi s1, s1, 1
  xori s1, s1, 0x2
  slli t4, s1, 1
  xor s1, s1, t4
  addi s1, s1, -5
  srli t4, s1, 3
  add s1, s1, t4
  beqz t1, rare_0
cell_1:
  xori s1, s1, 0x8
  slli t4, s1, 1
  xor s1, s1, t4
  addi s1, s1, -11
  srli t4, s1, 3
  add s1, s1, t4
  addi s1, s1, 14
  beqz t2, rare_1
cell_2:
  slli t4, s1, 1
  xor s1, s1, t4
  addi s1, s1, -17
  srli t4, s1, 3
  add s1, s1, t4
  addi s1, s1, 20
  xori s1, s1, 0x15
  beqz t3, rare_2
cell_3:
  xor s1, s1, t4
  addi s1, s1, -23
  srli t4, s1, 3
  add s1, s1, t4
  addi s1, s1, 26
  xori s1, s1, 0x1b
  slli t4, s1, 1
  beqz t5, rare_3
cell_4:
  addi s1, s1, -29
  srli t4, s1, 3
  add s1, s1, t4
  addi s1, s1, 32
  xori s1, s1, 0x21
  slli t4, s1, 1
  xor s1, s1, t4
  beqz t6, rare_4
cell_5:
  srli t4, s1, 3
  add s1, s1, t4
  addi s1, s1, 38
  xori s1, s1, 0x27
  slli t4, s1, 1
  xor s1, s1, t4
  addi s1, s1, -42
  beqz a1, rare_5
cell_end:
  addi s0, s0, -1
  bnez s0, cell_loop
  .option rvc

  beqz s1, fail_trap
  TEST_EXIT 0

  // TAKEN PATHS
rare_0:
  addi s1, s1, 100
  j cell_1
rare_1:
  addi s1, s1, 200
  xori s1, s1, 0x71
  j cell_2
rare_2:
  addi s1, s1, 300
  j cell_3
rare_3:
  addi s1, s1, 400
  xori s1, s1, 0x73
  j cell_4
rare_4:
  addi s1, s1, 500
  j cell_5
rare_5:
  addi s1, s1, 600
  xori s1, s1, 0x75
  j cell_end

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
