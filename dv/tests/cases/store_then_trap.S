// Stores next to traps and to loads that may pass them

#include "ysmt_test.h"

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li s1, 1000003
  li s2, 7
  li a0, 0x1122334455667788
  li a1, -2

  // A store, then an environment call right behind it
  sd a0, 0(s0)
  ecall
  ld a2, 0(s0)

  // A store, then a misaligned load
  sw a1, 8(s0)
  ld a3, 9(s0)
  lw a4, 8(s0)

  // A store whose data waits for a divide, then a load of the same word
  div t1, s1, s2
  sd t1, 16(s0)
  ld a5, 16(s0)
  add a6, a5, a0

  // A store whose address waits for a divide, then loads of the word and its neighbour
  div t2, s1, s1
  slli t2, t2, 3
  add t2, t2, s0
  sd a0, 24(t2)
  ld a7, 32(s0)
  ld t3, 40(s0)
  lbu t4, 35(s0)

  // Store and trap in one group
  sh a1, 48(s0)
  ebreak
  lh t5, 48(s0)

  // Read everything back
  ld s3, 0(s0)
  ld s4, 8(s0)
  ld s5, 16(s0)
  ld s6, 32(s0)
  ld s7, 48(s0)

  TEST_PASS

  // Skip the trapping instruction
  .balign 4
handler:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  jr t5

  TEST_DATA
  .balign 8
buffer:
  .zero 64

  TEST_HOST_WORDS
