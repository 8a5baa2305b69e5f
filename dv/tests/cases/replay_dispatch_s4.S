// Dependent dispatched in S+4 of a missed load

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li a0, 0

  // Keep rename busy so that the dependents dispatch a few cycles after the load
miss_load:
  ld t0, 0(s0)
  addi a1, a1, 1
  addi a2, a2, 2
  addi a3, a3, 3
  addi a4, a4, 4
  addi a5, a5, 5
  addi a6, a6, 6
  add t1, t0, a1
  ld t2, 8(t0)
  add a0, a0, t1
  add a0, a0, t2

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword table
  .dword 0x55

  TEST_HOST_WORDS
