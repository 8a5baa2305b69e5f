// Mispredicts resolved at the head behind a divide

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 1000003
  li s1, 7
  li s2, 6
  li a0, 0

1:
  // The branch waits for the divide and is taken, so it is mispredicted
  div t0, s0, s1
  bnez t0, 2f

  // Wrong path of independent work that completes before the branch resolves
  addi a1, zero, 11
  addi a2, zero, 12
  addi a3, zero, 13
  xori a4, a1, 0x55
  slli a5, a2, 3
  lui a6, 0x12345
  addi a7, zero, -1
  fmv.d.x f1, a1
  fsgnjn.d f2, f1, f1
  mul t1, a1, a2
  addi t2, zero, 5
  addi t3, zero, 6
  addi t4, zero, 7
  addi t5, zero, 8
  addi t6, zero, 9
  add a0, a0, a1
2:
  // Correct path reads registers the wrong path wrote
  add a0, a0, t0
  add a0, a0, a1
  add a0, a0, t3
  fmv.x.d t1, f2
  add a0, a0, t1
  addi s1, s1, 2
  addi s2, s2, -1
  bnez s2, 1b

  // The same with a not-taken branch whose fall-through runs on
  li s2, 4
3:
  div t0, s0, s1
  beqz t0, 4f
  addi a1, a1, 1
  addi a2, a2, 2
  add a3, a1, a2
4:
  addi s2, s2, -1
  bnez s2, 3b

  TEST_PASS

  TEST_HOST_WORDS
