// Environment calls in a loop, each a full flush of the thread

#include "ysmt_test.h"

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  li s2, 75
  li a0, 0

1:
  addi a0, a0, 1
  xori a1, a0, 5
  ecall
  add a2, a1, a0
  addi s2, s2, -1
  bnez s2, 1b

  TEST_PASS

  // Return past the environment call with a plain jump
  .balign 4
handler:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  jr t5

  TEST_HOST_WORDS
