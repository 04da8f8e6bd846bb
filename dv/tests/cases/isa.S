#include "common.h"

  TEST_START skip_trap

  la s0, buffer
  li s11, 3
isa_round:
  // INTEGER
  lui a0, 0x12345
  auipc a1, 0x10
  addi a2, a0, -5
  slti a3, a2, 7
  sltiu a3, a2, 7
  xori a3, a2, 0x7ff
  ori a3, a2, -1
  andi a3, a2, 0x0f0
  slli a4, a2, 33
  srli a4, a2, 17
  srai a4, a2, 63
  addiw a5, a2, 9
  slliw a5, a2, 31
  srliw a5, a2, 3
  sraiw a5, a2, 30
  add a6, a2, a3
  sub a6, a2, a3
  sll a6, a2, a3
  slt a6, a2, a3
  sltu a6, a2, a3
  xor a6, a2, a3
  srl a6, a2, a3
  sra a6, a2, a3
  or a6, a2, a3
  and a6, a2, a3
  addw a7, a2, a3
  subw a7, a2, a3
  sllw a7, a2, a3
  srlw a7, a2, a3
  sraw a7, a2, a3

  // MULTIPLY AND DIVIDE
  mul t0, a2, a3
  mulh t0, a2, a3
  mulhsu t0, a2, a3
  mulhu t0, a2, a3
  div t0, a2, a3
  divu t0, a2, a3
  rem t0, a2, a3
  remu t0, a2, a3
  mulw t0, a2, a3
  divw t0, a2, a3
  divuw t0, a2, a3
  remw t0, a2, a3
  remuw t0, a2, a3

  // LOADS AND STORES
  sb a2, 0(s0)
  sh a2, 2(s0)
  sw a2, 4(s0)
  sd a2, 8(s0)
  lb t1, 0(s0)
  lh t1, 2(s0)
  lw t1, 4(s0)
  ld t1, 8(s0)
  lbu t1, 1(s0)
  lhu t1, 2(s0)
  lwu t1, 4(s0)

  // ATOMICS
  addi t2, s0, 16
  lr.w t1, (t2)
  sc.w t3, a2, (t2)
  lr.d t1, (t2)
  sc.d t3, a2, (t2)
  amoswap.w t1, a2, (t2)
  amoadd.w t1, a2, (t2)
  amoxor.w t1, a2, (t2)
  amoand.w t1, a2, (t2)
  amoor.w t1, a2, (t2)
  amomin.w t1, a2, (t2)
  amomax.w t1, a2, (t2)
  amominu.w t1, a2, (t2)
  amomaxu.w t1, a2, (t2)
  amoswap.d.aqrl t1, a2, (t2)
  amoadd.d t1, a2, (t2)
  amomaxu.d t1, a2, (t2)

  // FLOATING POINT
  fcvt.d.l fa0, a2
  fcvt.s.w fa1, a3
  fsd fa0, 24(s0)
  fsw fa1, 32(s0)
  fld fa2, 24(s0)
  flw fa3, 32(s0)
  fadd.d fa4, fa0, fa2
  fsub.s fa5, fa1, fa3
  fmul.d fa4, fa4, fa2
  fdiv.d fa5, fa4, fa0
  fsqrt.s fa6, fa1
  fsqrt.d fa6, fa4
  fmadd.d fa7, fa0, fa2, fa4
  fmsub.s fa7, fa1, fa3, fa5
  fnmsub.d fa7, fa0, fa2, fa4
  fnmadd.s fa7, fa1, fa3, fa5
  fsgnj.d ft0, fa0, fa2
  fsgnjn.s ft0, fa1, fa3
  fsgnjx.d ft0, fa0, fa2
  fmin.s ft1, fa1, fa3
  fmax.d ft1, fa0, fa2
  fcvt.s.d ft2, fa0
  fcvt.d.s ft2, fa1
  feq.d t4, fa0, fa2
  flt.s t4, fa1, fa3
  fle.d t4, fa0, fa2
  fclass.s t4, fa1
  fclass.d t4, fa0
  fmv.x.w t4, fa1
  fmv.x.d t4, fa0
  fcvt.w.s t4, fa1
  fcvt.wu.d t4, fa0
  fcvt.l.d t4, fa0, rtz
  fcvt.lu.s t4, fa1
  fmv.w.x ft3, a2
  fmv.d.x ft3, a2
  fcvt.d.wu ft4, a3
  fcvt.s.lu ft4, a2

  // CSR ACCESS AND FENCES
  csrrw t5, mscratch, a2
  csrrs t5, mscratch, zero
  csrrc t5, mscratch, a3
  csrrwi t5, mscratch, 5
  csrrsi t5, mscratch, 0x1f
  csrrci t5, mscratch, 1
  csrr t5, mcycle
  fence
  fence rw, w
  fence.i

  // TRAPS, EACH SKIPPED BY THE HANDLER
  ecall
  .option push
  .option norvc
  ebreak
  .word 0x0000000b   // custom-0, illegal
  .option pop
  .hword 0x0000      // reserved compressed
  c.ebreak

  addi s11, s11, -1
  bnez s11, isa_round

  TEST_EXIT 0

// step over the trapping instruction and return
  .align 2
skip_trap:
  csrr t5, mepc
  lhu t6, 0(t5)
  andi t6, t6, 3
  addi t5, t5, 2
  li a0, 3
  bne t6, a0, 1f
  addi t5, t5, 2
1:
  csrw mepc, t5
  mret

  .bss
  .align 4
buffer:
  .space 64

  TOHOST_SECTION
