#include "common.h"

#define ROUNDS 20

  TEST_START fail_trap

  la sp, stack_top
  li s0, ROUNDS
  li s1, 0

  // A CALL THAT COMMITS, 33 TO 40 CALLS UNDER IT, THEN ITS RETURN
  // The outer call commits long before the chain unwinds. The chain pushes past the 32
  // slots, so the slot of the outer call's return address is written again, and the outer
  // return pops an address of the chain, which the back end corrects.
round_loop:
  andi a0, s0, 7
  addi a0, a0, 33
  call outer
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, round_loop

  beqz s1, fail_trap
  TEST_EXIT 0

outer:
  addi sp, sp, -16
  sd ra, 8(sp)
  call chain
  addi s1, s1, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

// a0 levels of plain calls, each with some work on the way down and up
chain:
  addi a0, a0, -1
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  xori s1, s1, 0x3c
  call chain
  ld ra, 8(sp)
  addi sp, sp, 16
  addi s1, s1, 2
1:
  addi a0, a0, 1
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 1024
stack_top:

  TOHOST_SECTION
