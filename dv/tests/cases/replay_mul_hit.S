// Multiply issue register at the hit

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 8
  li a0, 0
1:
  // A load, a multiply of its value and a consumer of the product
load_pair:
  ld t0, 0(s0)
  mul t1, t0, t0
  addi t2, t1, 3
  add a0, a0, t2
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x35

  TEST_HOST_WORDS
