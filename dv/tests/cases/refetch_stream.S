// Loads that pass an older store to their address, each refetched at the head

#include "ysmt_test.h"

#ifndef LOOP_COUNT
#define LOOP_COUNT 300
#endif

  TEST_BEGIN

  la s0, slot
  li s2, LOOP_COUNT
  li s3, 7
  li s4, 5

1:
  // Store data from a multiply chain, so the load below reads memory first
  mul t1, s3, s4
  mul t1, t1, s4
  sd t1, 0(s0)
  ld a0, 0(s0)
  add a1, a1, a0
  addi s3, s3, 1
  addi s2, s2, -1
  bnez s2, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
slot:
  .dword 0

  TEST_HOST_WORDS
