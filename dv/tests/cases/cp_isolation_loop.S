// Mispredicted branches between independent additions

#include "ysmt_test.h"

// Loop count, set per program in variants.list
#ifndef LOOP_COUNT
#define LOOP_COUNT 80
#endif

// Five independent additions, a branch that is never taken and one more addition.
// The test lists the pc of every branch on +mispredict_pc, so the front end
// predicts it taken each time and the branch resolves at once.
#define BLOCK            \
  addi a1, a1, 1;        \
  addi a2, a2, 1;        \
  addi a3, a3, 1;        \
  addi a4, a4, 1;        \
  addi a5, a5, 1;        \
  bne zero, zero, 1f;    \
  addi a0, a0, 1;        \
1:

  TEST_BEGIN

  li s0, LOOP_COUNT

  // Place the loop at offset 0x400, so that its head and its six branches
  // (0x414 + 28k) have fixed pcs
  .balign 0x400
2:
  BLOCK
  BLOCK
  BLOCK
  BLOCK
  BLOCK
  BLOCK
  addi s0, s0, -1
  bnez s0, 2b

  TEST_PASS

  TEST_HOST_WORDS
