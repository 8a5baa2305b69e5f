// Environment calls, breakpoints and misaligned accesses

#include "ysmt_test.h"

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li a0, 0

  // Environment call and breakpoint
  addi a0, a0, 1
  ecall
  addi a0, a0, 2
  ebreak
  addi a0, a0, 4

  // Misaligned load and store
  ld a1, 3(s0)
  addi a0, a0, 8
  sw a0, 2(s0)
  addi a0, a0, 16
  lw a2, 0(s0)

  // Trap with younger work in flight
  li t1, 1000
  li t2, 3
  div t3, t1, t2
  ecall
  add a3, t3, a0
  lh a4, 1(s0)
  add a5, a4, a3

  TEST_PASS

  // Count the trap and return past the instruction with a plain jump, so the
  // test needs no MRET
  .balign 4
handler:
  csrr t4, mcause
  add s1, s1, t4
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  jr t5

  TEST_DATA
  .balign 8
buffer:
  .dword 0x0807060504030201, 0

  TEST_HOST_WORDS
