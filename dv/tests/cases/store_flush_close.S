// Full flushes right behind committed stores, each store read back after the trap

#include "ysmt_test.h"

// A store of a fresh value, the trapping instruction behind it, and a read-back
.macro store_trap offset, trap
  addi a0, a0, 0x111
  sd a0, \offset(s0)
  \trap
  ld a1, \offset(s0)
  add s1, s1, a1
.endm

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li a0, 0x5a5a
  li s1, 0

  .irp offset, 0, 8, 16, 24, 32, 40, 48, 56
  store_trap \offset, ecall
  store_trap \offset, ebreak
  store_trap \offset, "ld a2, 3(s0)"
  .endr

  // Two stores, then a store behind a divide, each before an exception
  li t1, 1000003
  li t2, 7
  .rept 8
  addi a0, a0, 0x33
  sw a0, 64(s0)
  sh a0, 72(s0)
  ecall
  div t3, t1, t2
  sd t3, 80(s0)
  ecall
  ld a1, 64(s0)
  ld a2, 72(s0)
  ld a3, 80(s0)
  add s1, s1, a1
  add s1, s1, a2
  add s1, s1, a3
  .endr
  sd s1, 88(s0)

  TEST_PASS

  // Return past the trapping instruction
  .balign 4
handler:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  jr t5

  TEST_DATA
  .balign 8
buffer:
  .zero 96

  TEST_HOST_WORDS
