// Work around WFI instructions

#include "ysmt_test.h"

  TEST_BEGIN

  // Enable the timer interrupt in mie only. Its pending bit lets the reference
  // model pass every WFI without a trap, while the testbench wakes the parked
  // thread with a wake write.
  li t0, 0x80
  csrs mie, t0

  la s1, buffer
  li s0, 4
  li a0, 0
1:
  // Work in flight when the WFI retires
  addi a0, a0, 3
  sd a0, 0(s1)
  ld a1, 0(s1)
  mul a2, a1, a1
  wfi

  // Work after the wake
  add a0, a0, a2
  addi s1, s1, 8
  addi s0, s0, -1
  bnez s0, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
buffer:
  .zero 64

  TEST_HOST_WORDS
