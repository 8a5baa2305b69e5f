// Phases behind long divides, each filling one resource of the thread

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 0x7fffffffffff
  li s1, 3
  la s5, buffer
  li s3, 40

1:
  // FP queue: FP moves waiting on the divide
  div t0, s0, s1
  .irp reg, f1, f2, f3, f4, f5, f6, f7, f8, f9, f10
  fmv.d.x \reg, t0
  .endr

  // Memory queue: loads whose address waits on the divide
  div t0, s0, s1
  andi t1, t0, 0
  add t1, t1, s5
  .irp offset, 0, 8, 16, 24, 32, 40, 48, 56, 64, 72, 80, 88
  ld a0, \offset(t1)
  .endr

  // Integer queues: ALU micro-ops waiting on the divide
  div t0, s0, s1
  .irp reg, a1, a2, a3, a4, a5, a6, a7, t2, t3, t4, t5, t6, s2, s4, s6, s7
  add \reg, t0, s1
  .endr

  // Integer registers: independent writes behind the divide
  div t0, s0, s1
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7, t2, t3, t4, t5, t6, s2, s4, s6, s7, s8, s9, s10
  addi \reg, zero, 7
  xori \reg, \reg, 5
  .endr

  // FP registers: independent FP writes behind the divide
  div t0, s0, s1
  .irp reg, f11, f12, f13, f14, f15, f16, f17, f18, f19, f20, f21, f22, f23, f24, f25, f26, f27, f28, f29, f30
  fmv.d.x \reg, s1
  .endr

  // Reorder buffer: micro-ops without a destination behind the divide
  div t0, s0, s1
  .rept 72
  nop
  .endr

  addi s3, s3, -1
  bnez s3, 1b

  TEST_PASS

  TEST_DATA
  .balign 64
buffer:
  .rept 16
  .dword 0x0123456789abcdef
  .endr

  TEST_HOST_WORDS
