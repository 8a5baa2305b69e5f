// Dependent held across a miss

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 4
  li a0, 0
1:
  // The ALU dependent is ready in S+4 of the load
miss_load:
  ld t0, 0(s0)
  addi t1, t0, 5
  add a0, a0, t1
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x6a

  TEST_HOST_WORDS
