#include "common.h"

#define ROUNDS 8
#define TRAIN_CALLS 6

  TEST_START fail_trap

  la sp, stack_top
  li s0, ROUNDS
  li s1, 0
  la s2, patch_ret
  lw s3, 0(s2)
  li s4, 0x00150513  // addi a0, a0, 1

  // TRAIN THE RETURN, THEN PATCH IT OUT FOR ONE CALL
  // The predictor keeps a return at the window end of inner. Once it is an addi, predecode
  // finds no transfer there, and the block runs on to the return in the next window.
round_loop:
  li s5, TRAIN_CALLS
train_loop:
  call outer
  add s1, s1, a0
  addi s5, s5, -1
  bnez s5, train_loop

  sw s4, 0(s2)
  fence.i
  call outer
  add s1, s1, a0

  sw s3, 0(s2)
  fence.i
  addi s0, s0, -1
  bnez s0, round_loop

  beqz s1, fail_trap
  TEST_EXIT 0

  .option norvc
  .balign 64
outer:
  addi sp, sp, -16
  sd ra, 8(sp)
  call inner
  addi s1, s1, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  // patch_ret ends exactly at the end of its 32-byte window
  .balign 32
  .skip 20
inner:
  li a0, 3
  addi a0, a0, 2
patch_ret:
  ret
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
