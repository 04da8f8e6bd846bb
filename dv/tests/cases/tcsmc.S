#include "common.h"

#define PASSES      40
#define SPINS       24
#define SITE_FIVE   0x00500513     // addi a0, zero, 5
#define SITE_NINE   0x00900513     // addi a0, zero, 9

  TEST_START fail_trap

  li s0, PASSES
  li s1, 0
  la s2, site
  li s3, SITE_FIVE
  li s4, SITE_FIVE ^ SITE_NINE
  li s5, 0

  // PATCH LOOP
  // The site shares its line with the spin loop. The store invalidates that line while the
  // second spin still runs from it, and the site is only called again after fence.i.
patch_pass:
  call site
  add s1, s1, a0
  li a1, SPINS
  call spin
  xor s3, s3, s4
  sw s3, 0(s2)
  li a1, SPINS
  call spin
  fence.i
  addi s0, s0, -1
  bnez s0, patch_pass

  li t0, (PASSES / 2) * (5 + 9)
  bne s1, t0, fail_trap
  li t0, PASSES * 2 * SPINS
  bne s5, t0, fail_trap
  TEST_EXIT 0

  .option norvc
  .balign 64
spin:
  addi s5, s5, 1
  addi a1, a1, -1
  bnez a1, spin
  ret
site:
  addi a0, zero, 5
  ret
  .option rvc

  .align 2
fail_trap:
  TEST_EXIT 2

  TOHOST_SECTION
