#include "common.h"

#define VA_CODE   0x80200000
#define ASID_ONE  1
#define ASID_TWO  2
#define ROUNDS    7
#define CALLS     6
#define SITE_RET  0x01e  // window offset 30, lower half of a line
#define SITE_ADD  0x07e  // window offset 30, upper half of a line
#define SITE_DEEP 0x0d8  // window offset 24, its return at offset 30

// return in its 32-bit form
.macro LONG_RET
  .option push
  .option norvc
  jalr zero, 0(ra)
  .option pop
.endm

// pad a code page up to an offset
.macro PAGE_OFFSET page, offset
  .skip (\offset) - (. - \page)
.endm

  TEST_START m_trap
  PMP_OPEN

  // SV39 TABLES, VA_CODE ON PAGE_ONE UNDER ASID 1 AND ON PAGE_TWO UNDER ASID 2
  PTE_SET root_one, 2, l1_one, PTE_PTR
  PTE_SET_ABS l1_one, 0, 0x80000000, PTE_ALL | PTE_G
  PTE_SET l1_one, 1, l0_one, PTE_PTR
  PTE_SET l0_one, 0, page_one, PTE_CODE
  PTE_SET root_two, 2, l1_two, PTE_PTR
  PTE_SET_ABS l1_two, 0, 0x80000000, PTE_ALL | PTE_G
  PTE_SET l1_two, 1, l0_two, PTE_PTR
  PTE_SET l0_two, 0, page_two, PTE_CODE

  // satp of both address spaces
  la t2, satp_both
  la t0, root_one
  srli t0, t0, 12
  li t1, SATP_SV39 | (ASID_ONE << 44)
  or t0, t0, t1
  sd t0, 0(t2)
  csrw satp, t0
  la t0, root_two
  srli t0, t0, 12
  li t1, SATP_SV39 | (ASID_TWO << 44)
  or t0, t0, t1
  sd t0, 8(t2)
  sfence.vma

  // drop to S-mode
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  mret

// M-MODE TRAP HANDLER
// Only the final ecall from S-mode passes.
  .align 2
m_trap:
  csrr t5, mcause
  li t6, 9
  bne t5, t6, m_fail
  TEST_EXIT 0
m_fail:
  TEST_EXIT 2

// S-MODE
// Each round calls the three sites CALLS times and then switches to the other address space.
// Both ASIDs keep their own tables, which are never changed, so the switch needs no
// sfence.vma.
s_main:
  li s1, 0
  li s2, VA_CODE + SITE_RET
  li s3, VA_CODE + SITE_ADD
  li s4, VA_CODE + SITE_DEEP
  la s9, satp_both
  li s6, 0
  li s0, ROUNDS
round_loop:
  li s5, CALLS
call_loop:
  jalr ra, s2
  li a0, 0
  jalr ra, s3
  add s1, s1, a0
  jalr ra, s4
  add s1, s1, a0
  addi s5, s5, -1
  bnez s5, call_loop
  addi s0, s0, -1
  beqz s0, rounds_done

  // switch address spaces
  xori s6, s6, 8
  add t0, s9, s6
  ld t0, 0(t0)
  csrw satp, t0
  j round_loop

  // four rounds ran on page_one (0 + 3) and three on page_two (7 + 5)
rounds_done:
  li t0, CALLS * (4 * 3 + 3 * 12)
  bne s1, t0, s_fail
  ecall
s_fail:
  ebreak

// CODE PAGES, EACH SEEN ONLY AT VA_CODE
// A site holds a 16-bit return on page_one and a 32-bit instruction from the same offset on
// page_two.
  .balign 4096
page_one:
  PAGE_OFFSET page_one, SITE_RET
  c.jr ra
  c.nop
  PAGE_OFFSET page_one, SITE_ADD
  c.jr ra
  c.nop
  PAGE_OFFSET page_one, SITE_DEEP
  c.li a0, 1
  c.addi a0, 2
  c.nop
  c.jr ra
  c.nop

  .balign 4096
page_two:
  PAGE_OFFSET page_two, SITE_RET
  LONG_RET
  PAGE_OFFSET page_two, SITE_ADD
  .option push
  .option norvc
  addi a0, a0, 7
  .option pop
  c.jr ra
  PAGE_OFFSET page_two, SITE_DEEP
  c.li a0, 1
  c.addi a0, 4
  c.nop
  LONG_RET
  .balign 4096

  .data
  .balign 4096
root_one:
  .space 4096
l1_one:
  .space 4096
l0_one:
  .space 4096
root_two:
  .space 4096
l1_two:
  .space 4096
l0_two:
  .space 4096
satp_both:
  .dword 0, 0

  TOHOST_SECTION
