#include "common.h"

  TEST_START fail_trap

  la sp, stack_top

  // DEPTHS 36 TO 48
  li s0, 36
  li s1, 0
depth_loop:
  mv a0, s0
  call sum_down
  add s1, s1, a0
  addi s0, s0, 4
  li t0, 49
  blt s0, t0, depth_loop

  // MUTUAL RECURSION, 40 LEVELS
  li a0, 40
  call even_odd
  add s1, s1, a0

  // RECURSION THROUGH A FUNCTION POINTER
  li a0, 34
  la s2, ptr_down
  jalr ra, s2
  add s1, s1, a0

  // COROUTINE SWAPS THROUGH T0 AND RA
  la t0, co_start
  jalr t0, 0(t0)
co_start:
  la ra, co_b
  li s3, 6
co_a:
  addi s3, s3, -1
  jalr t0, 0(ra)
  bnez s3, co_a
  j co_done
co_b:
  addi s1, s1, 1
  jalr ra, 0(t0)
  addi s1, s1, 2
  jalr ra, 0(t0)
  addi s1, s1, 3
  jalr ra, 0(t0)
  j co_b

co_done:
  TEST_EXIT 0

// a0 = a0 + sum_down(a0 - 1)
sum_down:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  call sum_down
  ld t1, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  add a0, a0, t1
1:
  ret

even_odd:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  call odd_even
  ld ra, 8(sp)
  addi sp, sp, 16
  addi a0, a0, 1
1:
  ret

odd_even:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  call even_odd
  ld ra, 8(sp)
  addi sp, sp, 16
  addi a0, a0, 2
1:
  ret

ptr_down:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  jalr ra, s2
  ld ra, 8(sp)
  addi sp, sp, 16
  addi a0, a0, 3
1:
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
stack:
  .space 4096
stack_top:

  TOHOST_SECTION
