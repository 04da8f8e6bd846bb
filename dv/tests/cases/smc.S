#include "common.h"

  TEST_START fail_trap

  la sp, stack_top
  li s0, 24
  li s1, 0
  la s2, patch_imm
  la s4, patch_jump
  la s5, patch_straddle

smc_loop:
  // bump the immediate of the addi at patch_imm
  call imm_fn
  add s1, s1, a0
  lw t0, 0(s2)
  li t1, 1 << 20
  add t0, t0, t1
  sw t0, 0(s2)

  // flip the jump at patch_jump between its two targets
  call jump_fn
  add s1, s1, a0
  lw t0, 0(s4)
  la t1, jump_far
  la t2, jump_near
  andi t3, s0, 1
  beqz t3, 1f
  mv t1, t2
1:
  sub t1, t1, s4
  // J-type offset fields of jal x0
  srli t2, t1, 20
  andi t2, t2, 1
  slli t2, t2, 31
  srli t3, t1, 1
  andi t3, t3, 0x3ff
  slli t3, t3, 21
  or t2, t2, t3
  srli t3, t1, 11
  andi t3, t3, 1
  slli t3, t3, 20
  or t2, t2, t3
  srli t3, t1, 12
  andi t3, t3, 0xff
  slli t3, t3, 12
  or t2, t2, t3
  ori t2, t2, 0x6f
  sw t2, 0(s4)

  // rewrite both halves of the line-straddling addi
  call straddle_fn
  add s1, s1, a0
  lhu t0, 2(s5)
  addi t0, t0, 0x10
  sh t0, 2(s5)

  fence.i
  addi s0, s0, -1
  bnez s0, smc_loop

  // REPLACE ONE 32-BIT INSTRUCTION BY TWO COMPRESSED ONES
  call width_fn
  add s1, s1, a0
  la t0, patch_width
  li t1, 0x0505      // c.addi a0, 1
  sh t1, 0(t0)
  sh t1, 2(t0)
  fence.i
  call width_fn
  add s1, s1, a0

  TEST_EXIT 0

  .option norvc
  .balign 64
imm_fn:
patch_imm:
  addi a0, zero, 1
  ret

jump_fn:
  li a0, 0
patch_jump:
  j jump_near
jump_near:
  addi a0, a0, 5
  ret
  .balign 32
jump_far:
  addi a0, a0, 9
  ret

  .balign 64
  .skip 54
straddle_fn:
  li a0, 0
  nop
patch_straddle:
  addi a0, a0, 3
  ret

width_fn:
  li a0, 0
patch_width:
  addi a0, a0, 7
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
