#include "common.h"

#define PASSES 1000

  TEST_START fail_trap

  li s0, PASSES
  li s1, 0
  la t0, ring0
  jr t0

  // RING OF SIX LINES IN ONE SET
  // The blocks lie 16 KB apart, so that all six map to one set of the 4-way I-cache. Every
  // fill of the ring replaces a line of it, and its kill removes the trace lines built from
  // that line, while the lines still cached keep their trace lines hitting.
  .option norvc
  .org 0x403040
ring0:
  addi s1, s1, 1
  xori s1, s1, 0x15
  j ring1

  .org 0x407040
ring1:
  addi s1, s1, 2
  slli t0, s1, 1
  xor s1, s1, t0
  j ring2

  .org 0x40b040
ring2:
  addi s1, s1, 3
  xori s1, s1, 0x2a
  j ring3

  .org 0x40f040
ring3:
  addi s1, s1, 4
  srli t0, s1, 3
  xor s1, s1, t0
  j ring4

  .org 0x413040
ring4:
  addi s1, s1, 5
  xori s1, s1, 0x33
  j ring5

  .org 0x417040
ring5:
  addi s1, s1, 6
  addi s0, s0, -1
  beqz s0, ring_done
  j ring0
ring_done:
  beqz s1, fail_trap
  TEST_EXIT 0

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
