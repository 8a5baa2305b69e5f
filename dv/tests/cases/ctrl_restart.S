// Restartable loop of the thread-control tests

#include "ysmt_test.h"

  TEST_BEGIN

  // Set every value that the loop reads, so that a run started again from
  // the start pc retires the values of the reference
  la s0, scratch
  li s1, 0x9e3779b97f4a7c15
  li s2, 1
  li s3, 0
  li s5, 0
  li s4, 200

  // Mix a multiply chain with a store and load and an off-chain divide
1:
  mul t1, s2, s1
  add s3, s3, t1
  xor s2, s2, s3
  srli t2, s3, 7
  sd t2, 0(s0)
  ld t3, 0(s0)
  add s2, s2, t3
  andi t4, s2, 63
  addi t4, t4, 1
  divu t5, s3, t4
  add s5, s5, t5
  addi s4, s4, -1
  bnez s4, 1b

  TEST_PASS

  TEST_DATA
scratch:
  .dword 0

  TEST_HOST_WORDS
