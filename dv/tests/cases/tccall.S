#include "common.h"

  TEST_START fail_trap

  la sp, stack_top
  li s1, 0

  // WARM-UP PASS, THEN THE HOT PASS BETWEEN THE PHASE MARKERS
  li a0, 8
  call shapes
  csrwi mscratch, 1
  li a0, 200
  call shapes
  csrwi mscratch, 0

  TEST_EXIT 0

shapes:
  addi sp, sp, -16
  sd ra, 0(sp)

  // RETURN IN THE CALL'S OWN LINE: i0; jal ra,g; g0; g1; ret
  mv s0, a0
same_line:
  addi s1, s1, 1
  jal ra, leaf_short
  addi s0, s0, -1
  bnez s0, same_line

  // RETURN IN THE NEXT LINE: i0; jal ra,f; f0..f5, then f6; f7; ret
  mv s0, a0
next_line:
  addi s1, s1, 3
  jal ra, leaf_long
  addi s0, s0, -1
  bnez s0, next_line

  // CHAIN TWO DEEP IN ONE LINE: i0; jal ra,f; f0; jal t0,g; g0; g1; jr t0
  mv s0, a0
chain:
  addi s1, s1, 5
  jal ra, chain_outer
  addi s0, s0, -1
  bnez s0, chain

  // TWO LEAF CALLS IN ONE LINE
  mv s0, a0
two_calls:
  jal ra, leaf_tiny
  jal ra, leaf_tiny
  addi s0, s0, -1
  bnez s0, two_calls

  ld ra, 0(sp)
  addi sp, sp, 16
  ret

leaf_short:
  addi s1, s1, 7
  xori s1, s1, 0x55
  ret

leaf_long:
  addi s1, s1, 1
  addi s1, s1, 2
  addi s1, s1, 3
  addi s1, s1, 4
  addi s1, s1, 5
  addi s1, s1, 6
  addi s1, s1, 7
  addi s1, s1, 8
  ret

leaf_tiny:
  addi s1, s1, 9
  ret

// the inner call links through t0, so that the outer return address stays in ra
chain_outer:
  addi s1, s1, 2
  jal t0, chain_inner
  addi s1, s1, 4
  ret

chain_inner:
  addi s1, s1, 3
  xori s1, s1, 0x3c
  jr t0

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 1024
stack_top:

  TOHOST_SECTION
