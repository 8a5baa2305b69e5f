// Fast branches in back-to-back groups

#include "ysmt_test.h"

// Loop count, set per program in variants.list
#ifndef LOOP_COUNT
#define LOOP_COUNT 24
#endif

  TEST_BEGIN

  li s0, LOOP_COUNT
  li a0, 0
1:
  // Branches on ready operands, taken and not taken
  andi t0, s0, 1
  andi t1, s0, 2
  .rept 4
  beq zero, zero, 2f
  addi a0, a0, 100
2:
  bne zero, zero, 3f
  addi a0, a0, 1
3:
  beqz t0, 4f
  addi a0, a0, 2
4:
  bnez t1, 5f
  addi a0, a0, 3
5:
  blt t0, t1, 6f
  addi a0, a0, 4
6:
  .endr
  addi s0, s0, -1
  bnez s0, 1b

  TEST_PASS

  TEST_HOST_WORDS
