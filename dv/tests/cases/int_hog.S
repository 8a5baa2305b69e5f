// Integer register writes behind a divide chain, repeated

#include "ysmt_test.h"

#ifndef LOOP_COUNT
#define LOOP_COUNT 60
#endif

  TEST_BEGIN

  li s0, 0x7fffffffffff
  li s1, 3
  li s3, LOOP_COUNT

1:
  // Divide chain at the head
  div t0, s0, s1
  div t0, t0, s1

  // Independent integer writes, each taking a new register
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7, t1, t2, t3, t4, t5, t6, s2, s4, s5, s6, s7, s8
  addi \reg, zero, 1
  addi \reg, \reg, 2
  xori \reg, \reg, 3
  slli \reg, \reg, 1
  addi \reg, \reg, -4
  .endr

  add a0, a0, t0
  addi s3, s3, -1
  bnez s3, 1b

  TEST_PASS

  TEST_HOST_WORDS
