// Status of a killed load

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 4
  li a0, 0
1:
  // The branch is predicted to pc + 8 or + 12, where the killed load sits. The
  // first load after the restore takes the killed load's sequence number.
flush_branch:
  beqz s1, 2f
refetched_load:
  ld t1, 8(s0)
killed_load:
  ld t0, 0(s0)
  ld t2, 16(s0)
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
  .dword 0x10, 0x20, 0x30

  TEST_HOST_WORDS
