// Independent FP micro-ops that need the FP queue

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 0x4000000000000000
  fmv.d.x f1, s0
  li s4, 400

  // FP stream, every micro-op in the FP queue
1:
  .irp reg, f2, f3, f4, f5, f6, f7, f8, f9, f10, f11, f12, f13, f14, f15
  fsgnjn.d \reg, f1, f1
  .endr
  addi s4, s4, -1
  bnez s4, 1b

  TEST_PASS

  TEST_HOST_WORDS
