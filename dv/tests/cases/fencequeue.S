#include "common.h"

#define ITERATIONS 40

  TEST_START fail_trap

  la sp, stack_top
  li s0, ITERATIONS
  li s1, 0
  la s2, patch_imm

  // STRAIGHT RUNS, THEN A PATCH AND FENCE.I
  // Every fence.i clears the trace cache, so the next pass decodes the straight run again
  // and its lines arrive faster than the trace cache writes them. The patched function is
  // called again right before its store and fence.i, so lines of its old code are still in
  // the write queue when the fence is accepted.
fence_loop:
  call straight
  call straight
  call patched
  add s1, s1, a0
  call patched
  add s1, s1, a0
  lw t0, 0(s2)
  li t1, 1 << 20
  add t0, t0, t1
  sw t0, 0(s2)
  fence.i
  call patched
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, fence_loop

  // the immediate went from 1 to 1 + ITERATIONS
  call patched
  li t0, 1 + ITERATIONS
  bne a0, t0, fail_trap
  TEST_EXIT 0

  .macro EIGHT base
  addi s1, s1, \base
  xori s1, s1, \base + 1
  addi s1, s1, \base + 2
  slli t2, s1, 1
  xor s1, s1, t2
  addi s1, s1, \base + 3
  srli t2, s1, 2
  add s1, s1, t2
  .endm

  .option norvc
  .balign 64
straight:
  EIGHT 1
  EIGHT 5
  EIGHT 9
  EIGHT 13
  EIGHT 17
  EIGHT 21
  EIGHT 25
  EIGHT 29
  EIGHT 33
  EIGHT 37
  EIGHT 41
  EIGHT 45
  ret

  .balign 64
patched:
  addi s1, s1, 3
patch_imm:
  addi a0, zero, 1
  xori s1, s1, 0x5
  ret
  .option rvc

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 256
stack_top:

  TOHOST_SECTION
