// Loads of two threads two cycles apart

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 8
  li a0, 0
1:
  // A load with a dependent, repeated on both threads
status_load:
  ld t0, 0(s0)
  addi t1, t0, 7
  add a0, a0, t1
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x2f

  TEST_HOST_WORDS
