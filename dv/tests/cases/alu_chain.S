// Dependent ALU chains

#include "ysmt_test.h"

  TEST_BEGIN

  // Build a value through a single dependent chain
  li a0, 0x123456789
  addi a0, a0, 17
  slli a0, a0, 3
  xori a0, a0, -1
  add a0, a0, a0
  srai a0, a0, 2
  ori a0, a0, 0x55
  andi a0, a0, 0x7f0
  sub a0, zero, a0
  sltiu a1, a0, 1
  add a0, a0, a1
  srli a0, a0, 1
  addiw a0, a0, -9
  sllw a0, a0, a0
  sraw a0, a0, a1
  slt a1, a0, zero
  sltu a1, zero, a1
  or a0, a0, a1

  // Run two interleaved chains
  li s2, 1
  li s3, 3
  li s4, 40
chain_loop:
  add s2, s2, s3
  xor s3, s3, s2
  slli s5, s2, 7
  srl s5, s5, s3
  and s2, s2, s5
  addi s2, s2, 13
  or s3, s3, s2
  subw s3, s3, s2
  addi s4, s4, -1
  bnez s4, chain_loop

  // Chain through every operand position
  li t0, 7
  add t1, t0, t0
  add t2, t1, t0
  add t3, t2, t1
  add t4, t3, t2
  add t5, t4, t3
  add t6, t5, t4
  add t0, t6, t5
  add t1, t0, t6
  mv a2, t1
  mv a3, a2
  mv a4, a3
  neg a5, a4
  not a6, a5
  seqz a7, a6
  snez a7, a7
  sext.w a6, a6

  TEST_PASS

  TEST_HOST_WORDS
