// A divide inside a stream of multiplies

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 0x123456789
  li s1, 0x9876
  li s2, 3

1:
  // Multiplies before the divide
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7, t1, t2, t3, t4
  mul \reg, s0, s1
  .endr

  div t0, s0, s1

  // Multiplies while the divide runs
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7, t1, t2, t3, t4, t5, t6, s3, s4
  mulh \reg, s0, s0
  mulhu \reg, s1, s0
  mulw \reg, s1, s1
  .endr

  // Use the quotient
  add s0, s0, t0
  mul s5, t0, s1
  add s0, s0, s5
  addi s2, s2, -1
  bnez s2, 1b

  TEST_PASS

  TEST_HOST_WORDS
