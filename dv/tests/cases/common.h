// Shared start-up, exit and trap macros of the test programs.

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80

#define PTE_PTR   (PTE_V)
#define PTE_CODE  (PTE_V | PTE_R | PTE_X | PTE_A)
#define PTE_DATA  (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define PTE_ALL   (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

#define MSTATUS_MPP_MASK (3 << 11)
#define MSTATUS_MPP_S    (1 << 11)
#define MSTATUS_MPP_U    (0 << 11)
#define MSTATUS_SPP      (1 << 8)
#define MSTATUS_FS_INIT  (1 << 13)

#define SATP_SV39 (8 << 60)
#define SATP_SV48 (9 << 60)

// start in M-mode with the trap vector set and the FPU on
.macro TEST_START handler
  .section .text.init, "ax"
  .globl _start
_start:
  la t0, \handler
  csrw mtvec, t0
  li t0, MSTATUS_FS_INIT
  csrs mstatus, t0
.endm

// tohost write that ends the run; code 0 is a pass
.macro TEST_EXIT code
  li t5, ((\code) << 1) | 1
  la t6, tohost
  sd t5, 0(t6)
1:
  j 1b
.endm

// open every address to S- and U-mode
.macro PMP_OPEN
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
.endm

// write one PTE: table[index] = (pa >> 12) << 10 | flags
.macro PTE_SET table, index, pa, flags
  la t0, \table
  li t1, (\index) * 8
  add t0, t0, t1
  la t1, \pa
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, \flags
  sd t1, 0(t0)
.endm

// same with an absolute physical address
.macro PTE_SET_ABS table, index, pa, flags
  la t0, \table
  li t1, (\index) * 8
  add t0, t0, t1
  li t1, \pa
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, \flags
  sd t1, 0(t0)
.endm

.macro TOHOST_SECTION
  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
.endm
