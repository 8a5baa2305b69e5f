// Dependent loads that chase a list, for a thread whose loads all miss

#include "ysmt_test.h"

  TEST_BEGIN

  la a0, node0
  li s2, 64

1:
  ld a0, 0(a0)
  addi s2, s2, -1
  bnez s2, 1b

  TEST_PASS

  TEST_DATA
  .balign 64
node0:
  .dword node1
  .balign 64
node1:
  .dword node2
  .balign 64
node2:
  .dword node3
  .balign 64
node3:
  .dword node0

  TEST_HOST_WORDS
