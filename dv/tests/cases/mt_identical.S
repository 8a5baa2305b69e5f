// Mixed loop run on four threads at once for the fairness target

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 0x9e3779b9
  li s2, 0
  li s4, 1200

  // Dependent chain, loads, a store, a multiply and a data-dependent branch
1:
  andi t0, s2, 56
  add t1, s0, t0
  ld a0, 0(t1)
  ld a1, 64(t1)
  add a2, a0, a1
  xor a3, a2, s1
  mul a4, a3, s1
  srli a5, a4, 7
  sd a5, 128(t1)
  andi t2, a5, 1
  beqz t2, 2f
  addi s2, s2, 8
  xori a6, a5, 0x3c
2:
  addi s2, s2, 8
  add a7, a3, a5
  slli t3, a7, 2
  or t4, t3, a2
  sub t5, t4, a0
  addi s4, s4, -1
  bnez s4, 1b

  TEST_PASS

  TEST_DATA
  .balign 64
table:
  .rept 24
  .dword 0x0123456789abcdef
  .endr

  TEST_HOST_WORDS
