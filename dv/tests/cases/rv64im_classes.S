// Every RV64IM instruction class

#include "ysmt_test.h"

  TEST_BEGIN

  // Upper immediates
  lui a0, 0x80000
  lui a1, 0x7ffff
  auipc a2, 0
  auipc a3, 0xfffff

  // Register-immediate operations
  li s0, -0x5a5a5a5a5a5a5a5b
  addi a0, s0, -2048
  addi a1, s0, 2047
  slti a2, s0, -1
  slti a3, s0, 0x7ff
  sltiu a4, s0, -1
  sltiu a5, zero, 1
  xori a6, s0, -1
  ori a7, s0, 0x0f0
  andi t0, s0, -16
  slli t1, s0, 63
  slli t2, s0, 1
  srli t3, s0, 63
  srli t4, s0, 0
  srai t5, s0, 63
  srai t6, s0, 17

  // Register-register operations
  li s1, 0x0123456789abcdef
  li s2, 67
  add a0, s0, s1
  sub a1, s0, s1
  sll a2, s1, s2
  slt a3, s0, s1
  slt a4, s1, s0
  sltu a5, s0, s1
  sltu a6, s1, s0
  xor a7, s0, s1
  srl t0, s0, s2
  sra t1, s0, s2
  or t2, s0, s1
  and t3, s0, s1

  // Word operations
  addiw a0, s1, 1
  addiw a1, s0, -1
  slliw a2, s1, 31
  srliw a3, s0, 31
  srliw a4, s0, 0
  sraiw a5, s0, 31
  sraiw a6, s1, 4
  addw a7, s0, s1
  subw t0, s1, s0
  sllw t1, s1, s2
  srlw t2, s0, s2
  sraw t3, s0, s2
  sraw t4, s1, s2

  // Multiply and divide
  mul a0, s0, s1
  mulh a1, s0, s1
  mulhsu a2, s0, s1
  mulhu a3, s0, s1
  mulw a4, s0, s1
  div a5, s0, s1
  divu a6, s0, s1
  rem a7, s0, s1
  remu t0, s0, s1
  divw t1, s0, s2
  divuw t2, s0, s2
  remw t3, s0, s2
  remuw t4, s0, s2

  // Loads and stores
  la s3, buffer
  sd s0, 0(s3)
  sw s1, 8(s3)
  sh s1, 12(s3)
  sb s1, 14(s3)
  sb s0, 15(s3)
  ld a0, 0(s3)
  lw a1, 0(s3)
  lwu a2, 4(s3)
  lh a3, 2(s3)
  lhu a4, 6(s3)
  lb a5, 7(s3)
  lbu a6, 15(s3)
  ld a7, 8(s3)

  // Conditional branches, each taken and not taken
  li t0, -1
  li t1, 1
  beq t0, t1, 1f
  addi a0, zero, 1
1:
  beq t0, t0, 1f
  addi a0, zero, 2
1:
  bne t0, t0, 1f
  addi a1, zero, 1
1:
  bne t0, t1, 1f
  addi a1, zero, 2
1:
  blt t1, t0, 1f
  addi a2, zero, 1
1:
  blt t0, t1, 1f
  addi a2, zero, 2
1:
  bge t0, t1, 1f
  addi a3, zero, 1
1:
  bge t1, t1, 1f
  addi a3, zero, 2
1:
  bltu t0, t1, 1f
  addi a4, zero, 1
1:
  bltu t1, t0, 1f
  addi a4, zero, 2
1:
  bgeu t1, t0, 1f
  addi a5, zero, 1
1:
  bgeu t0, t1, 1f
  addi a5, zero, 2
1:

  // Jumps with links
  jal ra, subroutine
  mv a6, ra
  la t2, 2f
  jalr a7, 0(t2)
  addi a7, zero, 99
2:
  la t2, 3f
  jalr zero, 4(t2)
3:
  addi t3, zero, 5
  addi t3, zero, 6
  jal zero, 4f
  addi t3, zero, 7
4:

  // Fence and no-ops
  fence
  nop
  addi zero, t3, 1

  TEST_PASS

subroutine:
  addi t5, ra, 1
  ret

  TEST_DATA
  .balign 8
buffer:
  .dword 0, 0, 0, 0

  TEST_HOST_WORDS
