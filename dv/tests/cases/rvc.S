#include "common.h"

  TEST_START fail_trap

  la sp, stack_top
  la s0, buffer
  li s1, 0
  li a0, 12
  .option rvc

  // MIXED LOOP, ALL COMPRESSED FORMS
round:
  c.addi4spn a1, sp, 16
  c.li a2, 7
  c.lui a3, 3
  c.addi a2, -1
  c.addiw a2, 2
  c.addi16sp sp, -32
  c.addi16sp sp, 32
  c.sw a2, 0(s0)
  c.lw a4, 0(s0)
  c.sd a3, 8(s0)
  c.ld a5, 8(s0)
  c.fsd fa0, 16(s0)
  c.fld fa1, 16(s0)
  c.swsp a2, 0(sp)
  c.lwsp t3, 0(sp)
  c.sdsp a3, 8(sp)
  c.ldsp t0, 8(sp)
  c.fsdsp fa1, 16(sp)
  c.fldsp fa2, 16(sp)
  c.mv a1, a2
  c.srli a1, 1
  c.srai a1, 1
  c.andi a1, 0xd
  c.sub a1, a4
  c.xor a1, a5
  c.or a1, a3
  c.and a1, a2
  c.subw a1, a4
  c.addw a1, a5
  c.slli a1, 3
  c.add s1, a1
  c.nop
  .hword 0x0005      // c.addi x0, 1 (hint)
  .hword 0x4005      // c.li x0, 1 (hint)
  .hword 0x6005      // c.lui x0, 1 (hint)
  c.beqz a2, round_skip
  c.bnez a2, round_odd
round_skip:
  c.addi s1, 1
round_odd:
  .option norvc
  addi s1, s1, 1
  .option rvc
  c.addi s1, 2
  la t1, leaf
  c.jalr t1
  la t2, round_back
  c.jr t2
  c.addi s1, 5
round_back:
  addi a0, a0, -1
  c.beqz a0, 1f
  c.j round
1:

  // STRADDLE ACROSS A WINDOW
  li a0, 8
  j window_cross
  .balign 32
window_cross:
  .rept 15
  c.addi s1, 1
  .endr
  .option norvc
  addi s1, s1, 3
  .option rvc
  c.addi a0, -1
  c.bnez a0, window_cross

  // STRADDLE ACROSS A LINE
  li a0, 6
  j line_cross
  .balign 64
line_cross:
  .rept 31
  c.addi s1, 1
  .endr
  .option norvc
  xori s1, s1, 0x1f
  .option rvc
  c.addi a0, -1
  c.bnez a0, line_cross

  // BRANCH TO A 32-BIT INSTRUCTION AT WINDOW OFFSET 30
  li a0, 10
  j at_thirty
  .balign 32
  .rept 15
  c.addi s1, 1
  .endr
at_thirty:
  .option norvc
  addi s1, s1, 9
  .option rvc
  c.addi a0, -1
  c.beqz a0, 1f
  j at_thirty
1:

  // STRADDLE ACROSS A 4 KB PAGE
  li a0, 5
  j page_cross
  .balign 4096
  .skip 4096 - 32
page_cross:
  .rept 15
  c.addi s1, 1
  .endr
  .option norvc
  addi s1, s1, 11
  .option rvc
  c.addi a0, -1
  c.bnez a0, page_cross

  // ODD-HALFWORD TARGETS
  li a0, 20
odd_loop:
  c.nop
  .option norvc
  beq a0, zero, odd_done
  jal ra, odd_leaf
  .option rvc
  c.addi a0, -1
  c.j odd_loop
odd_done:

  TEST_EXIT 0

leaf:
  c.addi s1, 1
  c.jr ra

  c.nop
odd_leaf:
  c.addi s1, 3
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
buffer:
  .space 64
  .space 1024
stack_top:

  TOHOST_SECTION
