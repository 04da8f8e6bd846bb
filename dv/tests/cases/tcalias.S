#include "common.h"

#define ITERATIONS 800
#define LFSR_SEED  0x1d2b
#define LFSR_TAPS  0xb400

  TEST_START fail_trap

  li s0, ITERATIONS
  li s1, LFSR_SEED
  li s3, LFSR_TAPS
  la s4, function_table
  li a0, 0

  // CALL LOOP
  // Sixteen functions share their offset in a 4 KB page, so their trace lines compete for
  // the same trace sets and ways are rewritten while the FTQ still names them.
call_loop:
  andi t0, s1, 1
  srli s1, s1, 1
  neg t0, t0
  and t0, t0, s3
  xor s1, s1, t0

  andi t1, s1, 15
  slli t1, t1, 3
  add t1, t1, s4
  ld t2, 0(t1)
  jalr ra, t2
  addi s0, s0, -1
  bnez s0, call_loop

  TEST_EXIT 0

  .align 2
fail_trap:
  TEST_EXIT 2

// FUNCTIONS, ONE PER 4 KB PAGE
  .balign 4096
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .balign 4096
function_\k:
  addi a0, a0, \k + 1
  andi t0, a0, 4
  beqz t0, 1f
  addi a0, a0, 1
1:
  ret
  .endr

  .data
  .balign 8
function_table:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .dword function_\k
  .endr

  TOHOST_SECTION
