#include "common.h"

#define MAIN_OFFSET 0x7fc0000000   // VA 0x8040000000 minus PA 0x80000000
#define VA_FAR_FN   0xc0001000
#define ASID_ONE    5

  TEST_START m_trap
  PMP_OPEN

  // SV48 TABLES: 512 GB IDENTITY LEAF, 1 GB LEAF FOR THE MAIN CODE
  PTE_SET_ABS root, 0, 0x0, PTE_ALL
  PTE_SET root, 1, l2_main, PTE_PTR
  PTE_SET_ABS l2_main, 1, 0x80000000, PTE_ALL

  // copy far_fn to the fourth gigabyte
  la t0, far_fn
  la t1, far_fn_end
  li t2, VA_FAR_FN
1:
  lw t3, 0(t0)
  sw t3, 0(t2)
  addi t0, t0, 4
  addi t2, t2, 4
  bltu t0, t1, 1b
  fence.i

  la t0, root
  srli t0, t0, 12
  li t1, SATP_SV48 | (ASID_ONE << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  // enter S-mode through the 1 GB leaf
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_main
  li t1, MAIN_OFFSET
  add t0, t0, t1
  csrw mepc, t0
  mret

// M-MODE TRAP HANDLER
// The only trap allowed is the fetch page fault at the copied function.
  .align 2
m_trap:
  csrr t5, mcause
  li t6, 12
  bne t5, t6, m_fail
  csrr t5, mepc
  li t6, VA_FAR_FN
  bne t5, t6, m_fail
  TEST_EXIT 0
m_fail:
  TEST_EXIT 2

// S-MODE
s_main:
  li s1, 0
  la s2, near_fn
  li t0, MAIN_OFFSET
  sub s2, s2, t0
  li s3, VA_FAR_FN

  // both gigabytes of the 512 GB leaf, in turn
  li s0, 6
1:
  jalr ra, s2
  add s1, s1, a0
  jalr ra, s3
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  // take X away from the leaf and flush by the near address only
  PTE_SET_ABS root, 0, 0x0, PTE_DATA
  sfence.vma s2, zero

  // The far function must now fault, because the flush covers the whole leaf.
  jalr ra, s3
  add s1, s1, a0
  ecall

// CODE IN THE 512 GB LEAF
  .option norvc
  .balign 4096
near_fn:
  li a0, 0
  li t0, 7
1:
  addi a0, a0, 2
  addi t0, t0, -1
  bnez t0, 1b
  ret

  .balign 64
far_fn:
  li a0, 0
  li t0, 5
1:
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, 1b
  ret
far_fn_end:
  .option rvc

  .data
  .balign 4096
root:
  .space 4096
l2_main:
  .space 4096

  TOHOST_SECTION
