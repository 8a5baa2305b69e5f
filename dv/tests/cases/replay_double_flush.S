// Both threads flushed in one cycle

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 6
  li a0, 0
1:
  // A missed load and its held dependent, then a load behind a branch that
  // every thread mispredicts
miss_load:
  ld t0, 0(s0)
  addi t1, t0, 1
flush_branch:
  beqz s1, 2f
  addi a0, a0, 1
  ld t2, 8(s0)
  add a0, a0, t2
2:
  add a0, a0, t1
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x31, 0x62

  TEST_HOST_WORDS
