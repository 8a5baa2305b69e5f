// A long stream of stores, then loads of all of them

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, buffer
  li a0, 0x0102030405060708

  // Eighty stores to distinct addresses
  .set offset, 0
  .rept 40
  sd a0, offset(s0)
  addi a0, a0, 0x111
  .set offset, offset + 8
  .endr
  .rept 20
  sw a0, offset(s0)
  sw a0, offset + 4(s0)
  addi a0, a0, -0x77
  .set offset, offset + 8
  .endr

  // Loads of all of them
  li a1, 0
  .set offset, 0
  .rept 60
  ld t0, offset(s0)
  add a1, a1, t0
  .set offset, offset + 8
  .endr

  TEST_PASS

  TEST_DATA
  .balign 8
buffer:
  .zero 512

  TEST_HOST_WORDS
