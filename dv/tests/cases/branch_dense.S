// Branch-dense code that runs out of checkpoints

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 1000003
  li s1, 7
  li a0, 0

  // Hold twenty branches behind a divide, none taken
  div t0, s0, s1
  .rept 20
  beq t0, zero, 1f
  addi a0, a0, 1
1:
  .endr

  // Take the twelfth branch, which finds no checkpoint
  div t0, s0, s1
  .rept 11
  beq t0, zero, 1f
  addi a0, a0, 1
1:
  .endr
  bne t0, zero, 2f
  addi a0, a0, 100
  addi a1, a0, 100
  mul a2, a0, a0
2:
  .rept 8
  beq t0, zero, 1f
  addi a0, a0, 1
1:
  .endr

  // Take the third branch while younger ones hold checkpoints
  div t0, s0, s1
  beq t0, zero, 1f
  addi a0, a0, 1
1:
  beq t0, zero, 1f
  addi a0, a0, 1
1:
  bne t0, zero, 3f
  .rept 12
  beq t0, zero, 1f
  addi a0, a0, 7
1:
  .endr
3:
  addi a0, a0, 3

  // Branches without filler between them
  div t0, s0, s1
  .rept 16
  beq t0, zero, 4f
  .endr
  addi a0, a0, 5
4:

  // Loop whose branches follow the bits of a divide result
  li s2, 24
  li s3, 0x6a3f
5:
  divu t0, s3, s1
  add s3, s3, t0
  .irp bit, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9
  andi t1, t0, 1 << \bit
  bnez t1, 1f
  addi a0, a0, \bit
1:
  .endr
  addi s2, s2, -1
  bnez s2, 5b

  // Jumps in a row
  jal ra, 6f
6:
  jal ra, 6f
6:
  jal ra, 6f
6:
  jal ra, 6f
6:
  jal zero, 6f
  addi a0, a0, 99
6:

  TEST_PASS

  TEST_HOST_WORDS
