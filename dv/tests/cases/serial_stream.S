// CSR accesses, each a serializing micro-op, in a loop

#include "ysmt_test.h"

  TEST_BEGIN

  li s2, 400

1:
  csrr t0, mscratch
  addi t0, t0, 1
  csrw mscratch, t0
  addi s2, s2, -1
  bnez s2, 1b

  TEST_PASS

  TEST_HOST_WORDS
