#include "common.h"

  TEST_START fail_trap

  la sp, stack_top

  // HOT LOOP WITH DIRECT AND INDIRECT CALLS
  li s0, 150
  li s1, 0
  la s2, leaf_b
hot:
  call leaf_a
  jalr ra, s2
  andi t0, s0, 3
  bnez t0, 1f
  call middle
1:
  addi s0, s0, -1
  bnez s0, hot

  // CALLS IN A LOOP THAT SPANS TWO WINDOWS
  li s0, 60
  .balign 32
wide:
  addi s1, s1, 1
  call leaf_a
  addi s1, s1, 2
  addi s1, s1, 3
  addi s1, s1, 4
  addi s1, s1, 5
  call leaf_a
  addi s0, s0, -1
  bnez s0, wide

  TEST_EXIT 0

leaf_a:
  addi s1, s1, 1
  ret

leaf_b:
  xori s1, s1, 0x3c
  ret

// non-leaf that calls both leaves
middle:
  addi sp, sp, -16
  sd ra, 0(sp)
  call leaf_a
  call leaf_b
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 1024
stack_top:

  TOHOST_SECTION
