// Hit in S+5 against a wakeup of S+5

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 8
  li a0, 0
1:
  // A load on each thread, an ALU dependent and its consumer
load_pair:
  ld t0, 0(s0)
  addi t1, t0, 1
  xor t2, t1, s1
  add a0, a0, t2
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x77

  TEST_HOST_WORDS
