// FP micro-ops waiting on long divides

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 0x7fffffffffff
  li s1, 3
  li s4, 60

  // Fill the FP queue behind each divide
1:
  div t0, s0, s1
  fmv.d.x f1, t0
  .irp reg, f2, f3, f4, f5, f6, f7, f8, f9, f10, f11, f12, f13, f14, f15, f16, f17, f18, f19, f20, f21
  fsgnj.d \reg, f1, f1
  .endr
  addi s0, s0, -7
  addi s4, s4, -1
  bnez s4, 1b

  TEST_PASS

  TEST_HOST_WORDS
