#include "common.h"

#define ROUNDS 4
#define TRAIN_CALLS 6

  TEST_START fail_trap

  la sp, stack_top
  li s0, ROUNDS
  li s1, 0
  la s2, patch_ret

  // TRAIN A RETURN AT OFFSET 30, THEN MAKE IT A STRADDLING JALR
  // The predictors keep straddle_fn as a 16-bit return that ends at the window end. As
  // jalr x0, 0(ra) the first instruction reaches 2 bytes into the next window.
round_loop:
  li s5, TRAIN_CALLS
train_loop:
  jal ra, straddle_fn
  addi s1, s1, 1
  addi s5, s5, -1
  bnez s5, train_loop

  li t0, 0x8067
  sh t0, 0(s2)
  sh zero, 2(s2)
  fence.i
  jal ra, straddle_fn
  addi s1, s1, 1
  jal ra, straddle_fn
  addi s1, s1, 1

  li t0, 0x8082
  sh t0, 0(s2)
  li t0, 0x0001
  sh t0, 2(s2)
  fence.i
  addi s0, s0, -1
  bnez s0, round_loop

  beqz s1, fail_trap
  TEST_EXIT 0

  .balign 64
  .skip 30
straddle_fn:
patch_ret:
  .2byte 0x8082  // c.jr ra
  .2byte 0x0001  // c.nop

  .balign 4
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 256
stack_top:

  TOHOST_SECTION
