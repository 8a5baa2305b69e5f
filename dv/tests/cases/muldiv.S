// Multiply and divide corner cases

#include "ysmt_test.h"

  TEST_BEGIN

  li s0, 0x8000000000000000
  li s1, -1
  li s2, 0x7fffffffffffffff
  li s3, 0xffffffff80000000
  li s4, 0x00000000ffffffff
  li s5, 0x123456789abcdef1

  // Divide by zero
  div a0, s5, zero
  divu a1, s5, zero
  rem a2, s5, zero
  remu a3, s5, zero
  divw a4, s5, zero
  divuw a5, s5, zero
  remw a6, s5, zero
  remuw a7, s5, zero

  // Signed overflow
  div a0, s0, s1
  rem a1, s0, s1
  divw a2, s3, s1
  remw a3, s3, s1
  divu a4, s0, s1
  remu a5, s0, s1

  // Signs of quotient and remainder
  li t0, -7
  li t1, 2
  div a0, t0, t1
  rem a1, t0, t1
  div a2, t1, t0
  rem a3, t1, t0
  divu a4, t0, t1
  remu a5, t0, t1
  divw a6, t0, t1
  remuw a7, t0, t1

  // High products of every sign combination
  mulh a0, s0, s0
  mulh a1, s0, s2
  mulh a2, s1, s1
  mulhu a3, s1, s1
  mulhu a4, s0, s4
  mulhsu a5, s1, s1
  mulhsu a6, s0, s2
  mulhsu a7, s2, s0
  mul t2, s2, s2
  mulw t3, s4, s4
  mulw t4, s3, s1

  // Dependent multiply chain
  li t0, 3
  mul t0, t0, t0
  mul t0, t0, t0
  mul t0, t0, t0
  mul t0, t0, t0
  mulw t0, t0, t0
  mulh t1, t0, s5
  mul t1, t1, t0

  // Back-to-back divides, dependent and independent
  li t2, 1000003
  li t3, 97
  div t4, t2, t3
  div t5, t4, t3
  rem t6, t5, t3
  divu a0, s5, t3
  remu a1, s5, t2
  div a2, a0, a1
  mul a3, a2, t3

  // Divides mixed with independent multiplies
  li a4, 12345
  div a5, s5, a4
  mul a6, a4, a4
  mul a7, a6, a4
  mulhu s6, a7, s5
  rem s7, a5, a4
  add s8, s7, a6

  // Divide loop with a quotient feeding the next divisor
  li s9, 10
  li s10, 0x7654321
1:
  addi s11, s9, 3
  div s10, s10, s11
  rem t0, s10, s9
  add s10, s10, t0
  addi s10, s10, 1000
  addi s9, s9, -1
  bnez s9, 1b

  TEST_PASS

  TEST_HOST_WORDS
