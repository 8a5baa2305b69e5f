// Self-checking loop with an interrupt handler that returns

#include "ysmt_test.h"

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  li s0, 0
  li s1, 0
  li s4, 2000

  // Sum 1 to 2000 and check the result
1:
  addi s0, s0, 1
  add s1, s1, s0
  bne s0, s4, 1b
  li t1, 2001000
  bne s1, t1, fail

  TEST_PASS

fail:
  TEST_END_CODE(1)

  // Count the interrupt and return to the interrupted instruction
handler:
  csrr t2, mcause
  addi s5, s5, 1
  mret

  TEST_HOST_WORDS
