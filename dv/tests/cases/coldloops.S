#include "common.h"

#define PASSES    3
#define REGIONS   384
#define LFSR_SEED 0x2545f4914f6cdd1d

  TEST_START fail_trap

  li s0, PASSES
  li s1, 0
  li s2, LFSR_SEED

pass_loop:
  call regions
  addi s0, s0, -1
  bnez s0, pass_loop

  beqz s1, fail_trap
  TEST_EXIT 0

  // SHORT LOOPS OVER COLD CODE
  // Each region runs a loop of three or four rounds, drawn from an xorshift generator, and
  // then straight code. The regions take 96 KB, more than the I-cache holds, so every pass
  // finds them cold. When the loop branch is predicted to fall out a round early, fetch reads
  // the straight code behind it, and the redirect back to the loop top meets those fills.
  .macro REGION
  slli t1, s2, 13
  xor s2, s2, t1
  srli t1, s2, 7
  xor s2, s2, t1
  slli t1, s2, 17
  xor s2, s2, t1
  andi t0, s2, 1
  addi t0, t0, 3
1:
  addi s1, s1, 3
  xor s1, s1, t0
  slli t2, s1, 1
  add s1, s1, t2
  srli t2, s1, 3
  xor s1, s1, t2
  addi t0, t0, -1
  bnez t0, 1b
  .rept 48
  addi s1, s1, 1
  .endr
  .endm

  .option norvc
  .balign 64
regions:
  .rept REGIONS
  REGION
  .endr
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
