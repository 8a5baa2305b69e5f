// Loads killed after reception

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 4
  li a0, 0
1:
  // A divide holds retirement while the loads behind the mispredicted branch
  // are received and then killed
  div a1, s1, s1
flush_branch:
  bnez a1, 2f
  addi a0, a0, 1
killed_loads:
  ld t0, 0(s0)
  ld t1, 8(s0)
  ld t2, 16(s0)
  add a0, a0, t0
2:
  add a0, a0, t1
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x11, 0x22, 0x33

  TEST_HOST_WORDS
