// One divide at the head of a full reorder buffer

#include "ysmt_test.h"

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  li a0, 1000003
  li a1, 7

  // Place the divide at a sequence number that is a multiple of four. The
  // code runs straight from the start pc, so its sequence number is its word
  // offset.
  .balign 16
  div a2, a0, a1

  // Fill the rest of the reorder buffer behind the divide
  .rept 300
  nop
  .endr

  TEST_PASS

  // Return to the interrupted divide
handler:
  csrr t2, mcause
  addi s5, s5, 1
  mret

  TEST_HOST_WORDS
