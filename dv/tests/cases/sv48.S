#include "common.h"

#define VA_FAR      0x8000000000
#define VA_FAR_2M   0x8000200000
#define ASID_ONE    7

  TEST_START m_trap
  PMP_OPEN

  // SV48 TABLES: 512 GB IDENTITY LEAF, 4 KB AND 2 MB PAGES ABOVE IT
  PTE_SET_ABS root, 0, 0x0, PTE_ALL
  PTE_SET root, 1, l2_far, PTE_PTR
  PTE_SET l2_far, 0, l1_far, PTE_PTR
  PTE_SET l1_far, 0, l0_far, PTE_PTR
  PTE_SET_ABS l1_far, 1, 0x80000000, PTE_CODE
  PTE_SET l0_far, 0, far_page, PTE_CODE
  PTE_SET l0_far, 1, far_next, PTE_CODE

  la t0, root
  srli t0, t0, 12
  li t1, SATP_SV48 | (ASID_ONE << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  mret

  .align 2
m_trap:
  csrr t5, mcause
  li t6, 9
  bne t5, t6, m_fail
  TEST_EXIT 0
m_fail:
  TEST_EXIT 2

// S-MODE
s_main:
  li s1, 0

  // far 4 KB page, straddling into the next one
  li s0, 20
  li s2, VA_FAR + 0xfe8
1:
  jalr ra, s2
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  // identity code through the far 2 MB page
  li s0, 10
  la s2, loop_fn
  li t0, 0x80000000
  sub s2, s2, t0
  li t0, VA_FAR_2M
  add s2, s2, t0
1:
  jalr ra, s2
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  // flush by address, then by ASID, and run again
  li t0, VA_FAR
  sfence.vma t0, zero
  li s2, VA_FAR + 0xfe8
  jalr ra, s2
  add s1, s1, a0
  li t0, ASID_ONE
  sfence.vma zero, t0
  jalr ra, s2
  add s1, s1, a0

  ecall

loop_fn:
  li a0, 0
  li t0, 12
1:
  addi a0, a0, 2
  addi t0, t0, -1
  bnez t0, 1b
  ret

  .option norvc
  .balign 4096
far_page:
  .skip 0xfe8
  li a0, 0
  li t0, 3
1:
  addi a0, a0, 1
  addi t0, t0, -1
  bnez t0, 1b
  .option rvc
  c.nop
  .option norvc
  .hword 0x0513          // lower half of addi a0, a0, 1
far_next:
  .hword 0x0015
  addi a0, a0, 1
  ret
  .balign 4096
  .option rvc

  .data
  .balign 4096
root:
  .space 4096
l2_far:
  .space 4096
l1_far:
  .space 4096
l0_far:
  .space 4096

  TOHOST_SECTION
