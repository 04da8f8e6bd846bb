#include "common.h"

// Every level index of VA_REMAP differs (VA[47:39] 5, VA[38:30] 3, VA[29:21] 1, VA[20:12] 2),
// so that a stale-walk compare on the wrong bits misses the walk.
#define VA_REMAP   0x280c0202000
#define ASID_MAIN  9
#define VALUE_ONE  13
#define VALUE_TWO  31
#define PASSES     22
#define ROUNDS     (3 * PASSES)

// map the other page at VA_REMAP
.macro REMAP asid
  xor s5, s5, s9
  xor s7, s7, s10
  sd s5, 0(s4)
  sfence.vma s2, \asid
.endm

// Flush the page again after the call, so that the next call misses in the ITLB while fetch
// runs ahead of its sfence.vma, and that walk is still out when the sfence.vma is accepted.
.macro REMAP_ROUND asid
  jalr ra, s2
  bne a0, s7, s_fail
  add s1, s1, a0
  sfence.vma s2, zero
  REMAP \asid
.endm

  TEST_START m_trap
  PMP_OPEN

  // SV48 TABLES: 1 GB LEAF FOR THE PROGRAM, 4 KB PAGE AT VA_REMAP
  PTE_SET root, 0, l2_low, PTE_PTR
  PTE_SET_ABS l2_low, 2, 0x80000000, PTE_ALL | PTE_G
  PTE_SET root, 5, l2_far, PTE_PTR
  PTE_SET l2_far, 3, l1_far, PTE_PTR
  PTE_SET l1_far, 1, l0_far, PTE_PTR
  PTE_SET l0_far, 2, page_one, PTE_CODE

  la t0, root
  srli t0, t0, 12
  li t1, SATP_SV48 | (ASID_MAIN << 44)
  or t0, t0, t1
  csrw satp, t0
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
s_main:
  li s2, VA_REMAP
  li s3, ASID_MAIN
  la s4, l0_far
  addi s4, s4, 2 * 8

  // current PTE, and what flips it to the other page
  la t0, page_one
  la t1, page_two
  srli t0, t0, 12
  slli t0, t0, 10
  srli t1, t1, 12
  slli t1, t1, 10
  ori s5, t0, PTE_CODE
  xor s9, t0, t1

  // REMAP LOOP
  // Every call starts a 32-byte window, as in the Sv39 program.
  .option push
  .option norvc
  .balign 32
pass_window:
  li s0, PASSES
  li s1, 0
  li s7, VALUE_ONE
  li s10, VALUE_ONE ^ VALUE_TWO
remap_pass:
  REMAP zero
  REMAP_ROUND zero
  REMAP_ROUND s3
  jalr ra, s2
  bne a0, s7, s_fail
  add s1, s1, a0
  sfence.vma s2, zero
  addi s0, s0, -1
  bnez s0, remap_pass
  .option pop
  .if remap_pass - pass_window != 16
  .error "the first call of a pass must start a window"
  .endif

  // every round called the page it had just mapped
  li t0, (ROUNDS / 2) * (VALUE_ONE + VALUE_TWO)
  bne s1, t0, s_fail
  ecall
s_fail:
  ebreak

// CODE PAGES, EACH SEEN ONLY AT VA_REMAP
  .balign 4096
page_one:
  li a0, VALUE_ONE
  ret

  .balign 4096
page_two:
  li a0, VALUE_TWO
  ret

  .data
  .balign 4096
root:
  .space 4096
l2_low:
  .space 4096
l2_far:
  .space 4096
l1_far:
  .space 4096
l0_far:
  .space 4096

  TOHOST_SECTION
