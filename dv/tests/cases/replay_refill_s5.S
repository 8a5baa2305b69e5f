// Refill in the cycle after the miss

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 4
  li a0, 0
1:
  // The load misses and refills at once, its dependents follow
miss_load:
  ld t0, 0(s0)
  addi t1, t0, 1
  add t2, t0, t1
  add a0, a0, t2
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x4d

  TEST_HOST_WORDS
