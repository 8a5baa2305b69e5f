// Dependent load on the port when its producer misses

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, pointer
  li s1, 4
  li a0, 0
1:
  // Load a pointer, then a word through it
miss_load:
  ld t0, 0(s0)
  ld t1, 0(t0)
  add a0, a0, t1
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
pointer:
  .dword target
target:
  .dword 0x1234

  TEST_HOST_WORDS
