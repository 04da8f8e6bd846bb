#include "common.h"

#define ROUNDS 40
#define COLD_FROM 12

  TEST_START fail_trap

  la sp, stack_top
  li s1, 0

  // COLD SITES IN WINDOW BLOCKS
  // Every site below runs once, so predecode is the first to see each transfer.
  .rept 12
  jal ra, 2f
  add s1, s1, a0
  j 3f
  .balign 8
2:
  li a0, 1
  ret
3:
  .endr

  .rept 8
  la t1, 2f
  jalr ra, 0(t1)
  add s1, s1, a0
  j 3f
2:
  addi a0, s1, 2
  ret
3:
  .endr

  // co-routine pairs: jalr ra, (t0) and jalr t0, (ra) each pop, then push
  .rept 8
  la t0, 2f
  jalr ra, 0(t0)
  add s1, s1, a0
  j 3f
2:
  li a0, 5
  jalr t0, 0(ra)
3:
  .endr

  // a call to the next instruction, then a return that the stack gets wrong
  .rept 3
  jal ra, 2f
  j 3f
2:
  mv s3, ra
  jal ra, 4f
4:
  mv ra, s3
  ret
3:
  .endr

  // nested cold calls
  .rept 3
  jal ra, 2f
  j 3f
2:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, 4f
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
4:
  addi s1, s1, 1
  ret
3:
  .endr

  // COLD SITES IN HOT LINES
  // Each loop skips its call sites until round COLD_FROM, so the sites are cold in lines that
  // the trace cache already holds, and later rounds deliver them from trace lines. Every copy
  // has its own sites and leaves.
  .rept 3
  li s2, 0
1:
  addi s2, s2, 1
  li t3, COLD_FROM
  blt s2, t3, 2f
  jal ra, 5f
  addi s1, s1, 1
  jal ra, 5f
2:
  addi s1, s1, 3
  li t3, ROUNDS
  blt s2, t3, 1b

  li s2, 0
3:
  addi s2, s2, 1
  li t3, COLD_FROM
  blt s2, t3, 4f
  la t1, 6f
  jalr ra, 0(t1)
  add s1, s1, a0
4:
  addi s1, s1, 1
  li t3, ROUNDS
  blt s2, t3, 3b

  li s2, 0
1:
  addi s2, s2, 1
  li t3, COLD_FROM
  blt s2, t3, 2f
  jal ra, 7f
  add s1, s1, a0
2:
  addi s1, s1, 2
  li t3, ROUNDS
  blt s2, t3, 1b

  // co-routine
  li s2, 0
3:
  addi s2, s2, 1
  li t3, COLD_FROM
  blt s2, t3, 4f
  la t0, 8f
  jalr ra, 0(t0)
  add s1, s1, a0
4:
  addi s1, s1, 1
  li t3, ROUNDS
  blt s2, t3, 3b

  // calls on one round in four
  li s2, 0
1:
  addi s2, s2, 1
  andi t3, s2, 3
  bnez t3, 2f
  jal ra, 5f
  jal ra, 6f
2:
  addi s1, s1, 1
  li t3, ROUNDS
  blt s2, t3, 1b
  j 9f

  .balign 64
5:
  addi a0, s2, 1
  ret
6:
  addi a0, s2, 3
  slli a0, a0, 1
  xor a0, a0, s1
  andi a0, a0, 255
  ret
7:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, 5b
  addi a0, a0, 1
  jal ra, 6b
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
8:
  li a0, 7
  jalr t0, 0(ra)
9:
  .endr

  beqz s1, fail_trap
  TEST_EXIT 0

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 256
stack_top:

  TOHOST_SECTION
