#include "common.h"

  TEST_START fail_trap

  // JUMP-TABLE DISPATCH, 160 ROUNDS
  li s0, 160
  li s1, 0
  li s2, 0x2a
  la s3, case_table
dispatch:
  // case index from a 16-bit LFSR, with case 0 made common
  srli t0, s2, 1
  andi t1, s2, 1
  beqz t1, 1f
  li t2, 0xb400
  xor t0, t0, t2
1:
  mv s2, t0
  andi t0, s2, 15
  sltiu t1, t0, 8
  bnez t1, 2f
  li t0, 0
2:
  slli t0, t0, 3
  add t0, s3, t0
  ld t0, 0(t0)
  jr t0

case_0:
  addi s1, s1, 1
  j case_end
case_1:
  addi s1, s1, 2
  slli s1, s1, 1
  j case_end
case_2:
  xori s1, s1, 0x55
  j case_end
case_3:
  addi s1, s1, -3
  srli s1, s1, 1
  addi s1, s1, 9
  j case_end
case_4:
  // nested dispatch through a second table
  andi t0, s1, 3
  la t1, small_table
  slli t0, t0, 3
  add t1, t1, t0
  ld t1, 0(t1)
  jalr ra, t1
  j case_end
case_5:
  add s1, s1, s0
  j case_end
case_6:
  sub s1, s1, s0
  j case_end
case_7:
  or s1, s1, s0
case_end:
  addi s0, s0, -1
  bnez s0, dispatch

  // indirect jump through a register reloaded each round
  li s0, 40
  la s4, hop_a
hop_loop:
  jr s4
hop_a:
  la s4, hop_b
  j hop_next
hop_b:
  la s4, hop_c
  j hop_next
hop_c:
  la s4, hop_a
hop_next:
  addi s0, s0, -1
  bnez s0, hop_loop

  TEST_EXIT 0

small_0:
  addi s1, s1, 11
  ret
small_1:
  addi s1, s1, 13
  ret
small_2:
  addi s1, s1, 17
  ret
small_3:
  addi s1, s1, 19
  ret

  .align 2
fail_trap:
  TEST_EXIT 2

  .data
  .align 3
case_table:
  .dword case_0, case_1, case_2, case_3, case_4, case_5, case_6, case_7
small_table:
  .dword small_0, small_1, small_2, small_3

  TOHOST_SECTION
