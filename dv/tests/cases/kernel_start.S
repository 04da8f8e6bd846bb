#include "common.h"

  TEST_START fail_trap

  la sp, stack_top
  call main
  bnez a0, fail_check
  TEST_EXIT 0

fail_check:
  TEST_EXIT 1

  .align 2
fail_trap:
  TEST_EXIT 2

  // MEMORY ROUTINES FOR COMPILER-EMITTED CALLS
  .text
  .globl memcpy
memcpy:
  mv t0, a0
  beqz a2, 2f
1:
  lbu t1, 0(a1)
  sb t1, 0(t0)
  addi a1, a1, 1
  addi t0, t0, 1
  addi a2, a2, -1
  bnez a2, 1b
2:
  ret

  .globl memset
memset:
  mv t0, a0
  beqz a2, 2f
1:
  sb a1, 0(t0)
  addi t0, t0, 1
  addi a2, a2, -1
  bnez a2, 1b
2:
  ret

  .bss
  .align 4
stack:
  .space 65536
stack_top:

  TOHOST_SECTION
