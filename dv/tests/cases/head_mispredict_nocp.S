// Mispredict without a checkpoint, resolved at the head

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 1000003
  li s1, 7
  li s2, 4
  li a0, 0

1:
  // Ten older branches on the divide take the thread's checkpoints
  div t0, s0, s1
  .rept 10
  beqz t0, 9f
  .endr

  // This branch finds no checkpoint and is mispredicted
  bnez t0, 2f
  addi a1, zero, 21
  addi a2, zero, 22
  add a3, a1, a2
  fmv.d.x f3, a3
  mul a4, a1, a2
  addi a5, zero, 25
  addi a6, zero, 26
  slli a7, a5, 4
  addi a0, a0, 100
2:
  add a0, a0, t0
  add a0, a0, a3
  addi s1, s1, 3
  addi s2, s2, -1
  bnez s2, 1b
  j 3f

  // Never reached
9:
  addi a0, a0, -1000
3:

  TEST_PASS

  TEST_HOST_WORDS
