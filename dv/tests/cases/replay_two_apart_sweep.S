// Loads with a dependent at shifting distances, run on two threads

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 64
  li a0, 0
1:
  // A load and its dependent, then a gap of zero to three micro-ops
  ld t0, 0(s0)
  addi t1, t0, 7
  add a0, a0, t1
  andi t2, s1, 3
  beqz t2, 2f
  addi a1, a1, 1
  addi t2, t2, -1
  beqz t2, 2f
  addi a1, a1, 2
  addi t2, t2, -1
  beqz t2, 2f
  addi a1, a1, 3
2:
  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .rept 64
  .dword 0x2f
  .endr

  TEST_HOST_WORDS
