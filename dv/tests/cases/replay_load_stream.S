// Stream of independent loads, each with a dependent

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, words
  li s1, 48
  li a0, 0
1:
  // Eight loads per pass, so the load port is busy nearly every cycle
  .irp offset, 0, 8, 16, 24, 32, 40, 48, 56
  ld t0, \offset(s0)
  add a0, a0, t0
  .endr
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
words:
  .dword 1, 2, 3, 4, 5, 6, 7, 8

  TEST_HOST_WORDS
