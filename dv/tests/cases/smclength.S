#include "common.h"

#define ROUNDS 7
#define CALLS 6
#define RET_PAIR 0x00018082  // c.jr ra, then c.nop
#define RET_LONG 0x00008067  // jalr zero, 0(ra)

// Call \entry CALLS times per round. Between rounds the four bytes at \site flip between the
// two encodings, so the block is called as a 16-bit return that ends its window and as a
// 32-bit return that straddles into the next one, three times each way.
.macro SITE_ROUNDS entry, site
  la s2, \site
  li s3, RET_PAIR
  li s0, ROUNDS
1:
  li s5, CALLS
2:
  jal ra, \entry
  add s1, s1, a0
  addi s5, s5, -1
  bnez s5, 2b
  addi s0, s0, -1
  beqz s0, 3f

  // rewrite the site, low half first
  xor s3, s3, s4
  sh s3, 0(s2)
  srli t0, s3, 16
  sh t0, 2(s2)
  fence.i
  j 1b
3:
.endm

  TEST_START fail_trap

  la sp, stack_top
  li s1, 0
  li s4, RET_PAIR ^ RET_LONG

  // BLOCK AT WINDOW OFFSET 30, LOWER HALF OF A LINE
  li a0, 0
  SITE_ROUNDS first_fn, first_fn

  // THE SAME IN THE UPPER HALF, SO THE LONG FORM ALSO STRADDLES A LINE
  SITE_ROUNDS second_fn, second_fn

  // RETURN AT OFFSET 30 OF A BLOCK THAT STARTS AT OFFSET 24
  SITE_ROUNDS deep_fn, deep_site

  // every call of deep_fn returned 6
  li t0, ROUNDS * CALLS * 6
  bne s1, t0, fail_trap
  TEST_EXIT 0

  .balign 64
  .skip 30
first_fn:
  c.jr ra
  c.nop

  .balign 64
  .skip 62
second_fn:
  c.jr ra
  c.nop

  .balign 64
  .skip 24
deep_fn:
  c.li a0, 5
  c.addi a0, 1
  c.nop
deep_site:
  c.jr ra
  c.nop

  .align 2
fail_trap:
  TEST_EXIT 2

  .bss
  .align 4
  .space 256
stack_top:

  TOHOST_SECTION
