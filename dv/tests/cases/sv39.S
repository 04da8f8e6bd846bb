#include "common.h"

#define VA_CODE_A  0x80200000
#define VA_CODE_B  0x80201000
#define VA_HOLE    0x80202000
#define VA_CODE_U  0x80203000
#define ALIAS_1G   0x40000000
#define ASID_ONE   1
#define ASID_TWO   2

  TEST_START m_trap
  PMP_OPEN

  // PAGE TABLES FOR ASID 1
  PTE_SET_ABS root_one, 1, 0x80000000, PTE_ALL
  PTE_SET root_one, 2, l1_one, PTE_PTR
  PTE_SET_ABS l1_one, 0, 0x80000000, PTE_ALL | PTE_G
  PTE_SET l1_one, 1, l0_one, PTE_PTR
  PTE_SET l0_one, 0, code_a, PTE_CODE
  PTE_SET l0_one, 1, code_b, PTE_CODE
  PTE_SET l0_one, 3, code_u, PTE_CODE | PTE_U

  // PAGE TABLES FOR ASID 2, CODE_C IN PLACE OF CODE_B
  PTE_SET root_two, 2, l1_two, PTE_PTR
  PTE_SET_ABS l1_two, 0, 0x80000000, PTE_ALL | PTE_G
  PTE_SET l1_two, 1, l0_two, PTE_PTR
  PTE_SET l0_two, 0, code_a, PTE_CODE
  PTE_SET l0_two, 1, code_c, PTE_CODE

  // satp for both address spaces
  la t0, root_one
  srli t0, t0, 12
  li t1, SATP_SV39 | (ASID_ONE << 44)
  or t0, t0, t1
  la t2, satp_one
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
  .align 2
m_trap:
  csrr t5, mcause
  li t6, 8
  beq t5, t6, m_user_ecall
  li t6, 9
  beq t5, t6, m_super_ecall
  li t6, 12
  beq t5, t6, m_fetch_fault
  TEST_EXIT 2
m_user_ecall:
  la t5, s_back_from_user
  j m_return_to_s
m_fetch_fault:
  la t5, recovery
  ld t5, 0(t5)
m_return_to_s:
  csrw mepc, t5
  li t5, MSTATUS_MPP_MASK
  csrc mstatus, t5
  li t5, MSTATUS_MPP_S
  csrs mstatus, t5
  mret
m_super_ecall:
  TEST_EXIT 0

// S-MODE
s_main:
  la sp, stack_top
  li s1, 0

  // 4 KB pages with a straddle between two of them
  li s0, 16
  li s2, VA_CODE_A + 0xfe2
1:
  jalr ra, s2
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  // the same code through the 1 GB alias
  li s0, 12
  la s2, alias_loop
  li t0, ALIAS_1G
  sub s2, s2, t0
1:
  jalr ra, s2
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  // U-mode visit, back through ecall
  li t0, VA_CODE_U
  csrw sepc, t0
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  sret
s_back_from_user:

  // fault on the second half of a page-straddling instruction
  la t0, recovery
  la t1, after_upper_fault
  sd t1, 0(t0)
  li t0, VA_CODE_B + 0xffe
  jr t0
after_upper_fault:

  // fault on the first byte
  la t0, recovery
  la t1, after_first_fault
  sd t1, 0(t0)
  li t0, VA_HOLE
  jalr ra, t0
after_first_fault:

  // REMAP CODE_B TO CODE_C WITH EACH SFENCE.VMA FORM
  la s3, l0_one
  la s4, code_c
  la s5, code_b
  li s6, VA_CODE_B
  li s7, ASID_ONE
  li s8, 0
remap:
  li t0, VA_CODE_B + 0x100
  jalr ra, t0
  add s1, s1, a0
  // swap the two PPNs
  mv t0, s4
  mv s4, s5
  mv s5, t0
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_CODE
  sd t0, 8(s3)
  andi t1, s8, 3
  li t2, 1
  beq t1, t2, 2f
  li t2, 2
  beq t1, t2, 3f
  li t2, 3
  beq t1, t2, 4f
  sfence.vma s6, zero
  j 5f
2:
  sfence.vma s6, s7
  j 5f
3:
  sfence.vma zero, s7
  j 5f
4:
  sfence.vma
5:
  li t0, VA_CODE_B + 0x100
  jalr ra, t0
  add s1, s1, a0
  addi s8, s8, 1
  li t0, 8
  blt s8, t0, remap

  // SWITCH ADDRESS SPACES WITHOUT A FLUSH
  la s9, satp_one
  li s0, 4
1:
  ld t0, 8(s9)
  csrw satp, t0
  li t0, VA_CODE_B + 0x100
  jalr ra, t0
  add s1, s1, a0
  ld t0, 0(s9)
  csrw satp, t0
  li t0, VA_CODE_A + 0xfe2
  jalr ra, t0
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  ecall

alias_loop:
  li a0, 0
  li t0, 10
1:
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, 1b
  ret

// CODE PAGES
  .option norvc
  .balign 4096
code_b:
  .hword 0x0015          // upper half of addi a0, a0, 1
  addi a0, a0, 2
  ret
  .balign 256
  li a0, 100
  ret
  .skip 4094 - (. - code_b)
  .hword 0x0513          // lower half of addi a0, a0, 1, upper half unmapped

  .balign 4096
code_a:
  .skip 0xfe2
  li a0, 0
  li t0, 8
1:
  addi a0, a0, 1
  addi t0, t0, -1
  bnez t0, 1b
  nop
  nop
  .hword 0x0513          // lower half of addi a0, a0, 1

  .balign 4096
code_c:
  .hword 0x0015
  addi a0, a0, 4
  ret
  .balign 256
  li a0, 200
  ret
  .balign 4096

code_u:
  li t0, 5
1:
  addi t0, t0, -1
  bnez t0, 1b
  ecall
  .balign 4096
  .option rvc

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
satp_one:
  .dword 0, 0
recovery:
  .dword 0
  .balign 16
  .space 1024
stack_top:

  TOHOST_SECTION
