#include "common.h"

#define ITERATIONS 1500

  TEST_START fail_trap

  li s0, ITERATIONS
  li s1, 0

  // LINES OF THREE TAKEN TRANSFERS
  // Each hop holds one instruction and a jump, and every third hop ends in a taken
  // conditional branch, so every trace line ends after three taken transfers and appends
  // three history pairs. The hops are spread over windows so that the pairs differ.
  .option norvc
hop_loop:
  addi s1, s1, 1
  j hop_1
  .balign 32
hop_1:
  xori s1, s1, 0x21
  j hop_2
  .balign 16
hop_2:
  addi s1, s1, 2
  bnez s0, hop_3
  j fail_trap
  .balign 32
hop_3:
  slli t0, s1, 1
  j hop_4
  .balign 8
hop_4:
  xor s1, s1, t0
  j hop_5
  .balign 32
hop_5:
  addi s1, s1, 3
  bnez s0, hop_6
  j fail_trap
  .balign 16
hop_6:
  srli t0, s1, 2
  j hop_7
  .balign 32
hop_7:
  add s1, s1, t0
  j hop_8
  .balign 8
hop_8:
  addi s0, s0, -1
  bnez s0, hop_loop
  .option rvc

  beqz s1, fail_trap
  TEST_EXIT 0

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
