// Producers and consumers that reuse freed registers

#include "ysmt_test.h"

  TEST_BEGIN

  li s1, 16
  li a0, 0
1:
  // Each producer is read by the next micro-op
  addi t0, s1, 1
  add t1, t0, t0
  addi t2, t1, 2
  add t3, t2, t1
  addi t4, t3, 3
  add a0, a0, t4
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_HOST_WORDS
