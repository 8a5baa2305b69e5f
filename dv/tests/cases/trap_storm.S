// Several hundred traps of every kind

#include "ysmt_test.h"

#ifndef LOOP_COUNT
#define LOOP_COUNT 50
#endif

#define TRAPS_PER_LOOP 7
#define CAUSES_PER_LOOP (11 + 11 + 11 + 3 + 4 + 6 + 4)

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li s1, 0
  li s2, 0
  li s3, LOOP_COUNT
  li s4, 1000003
  li a0, 0

loop:
  // Environment call behind a divide
  div t1, s4, s3
  ecall
  add a0, a0, t1

  // Two environment calls in a row
  ecall
  ecall

  // Breakpoint between dependent additions
  addi a1, a0, 3
  ebreak
  xor a0, a0, a1

  // Misaligned load at an offset that moves with the loop
  andi t2, s3, 6
  add t2, t2, s0
  ld a2, 1(t2)
  add a0, a0, a2

  // Misaligned store, then a load of the same word
  sw a0, 2(s0)
  lw a3, 0(s0)
  add a0, a0, a3

  // Misaligned halfword load behind a multiply
  mul t3, a0, s4
  lh a4, 1(s0)
  add a0, a0, t3

  addi s3, s3, -1
  bnez s3, loop

  // Check the trap count and the sum of the causes
  li t0, LOOP_COUNT * TRAPS_PER_LOOP
  bne s1, t0, fail
  li t0, LOOP_COUNT * CAUSES_PER_LOOP
  bne s2, t0, fail
  sd a0, 8(s0)

  TEST_PASS

fail:
  TEST_END_CODE(1)

  // Count the trap and its cause, and return past the instruction with a plain
  // jump, so the test needs no MRET
  .balign 4
handler:
  csrr t4, mcause
  add s2, s2, t4
  addi s1, s1, 1
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  jr t5

  TEST_DATA
  .balign 8
buffer:
  .dword 0x0807060504030201, 0

  TEST_HOST_WORDS
