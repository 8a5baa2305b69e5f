// Flush in the select cycle of a multiply or a load

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 8
  li a0, 0
1:
  // The branch is predicted to pc + 8 or + 12, which puts the multiply and the
  // loads on the killed path
flush_branch:
  beqz s1, 2f
  addi a0, a0, 1
  mul t0, s1, s1
wrong_load:
  ld t1, 0(s0)
  ld t2, 8(s0)
  add a0, a0, t0
  add a0, a0, t1
  add a0, a0, t2
2:
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x21, 0x43

  TEST_HOST_WORDS
