// Loads and stores of every width

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, pattern
  la s1, scratch

  // Signed and unsigned loads of every width
  ld a0, 0(s0)
  lw a1, 0(s0)
  lw a2, 4(s0)
  lwu a3, 4(s0)
  lh a4, 6(s0)
  lhu a5, 6(s0)
  lh a6, 2(s0)
  lb a7, 7(s0)
  lbu t0, 7(s0)
  lb t1, 0(s0)
  lbu t2, 3(s0)
  lw t3, 8(s0)
  lwu t4, 12(s0)
  lh t5, 14(s0)
  lhu t6, 10(s0)

  // Stores of every width and offsets
  li s2, 0xfedcba9876543210
  sd s2, 0(s1)
  sw s2, 8(s1)
  sw s2, 12(s1)
  sh s2, 16(s1)
  sh s2, 18(s1)
  sh s2, 20(s1)
  sh s2, 22(s1)
  sb s2, 24(s1)
  sb s2, 25(s1)
  sb s2, 26(s1)
  sb s2, 27(s1)
  sb s2, 28(s1)
  sb s2, 29(s1)
  sb s2, 30(s1)
  sb s2, 31(s1)
  ld a0, 0(s1)
  ld a1, 8(s1)
  ld a2, 16(s1)
  ld a3, 24(s1)

  // Partial overwrite and read back
  li s3, 0x80
  sb s3, 1(s1)
  lb a4, 1(s1)
  lbu a5, 1(s1)
  ld a6, 0(s1)
  li s3, 0x8001
  sh s3, 4(s1)
  lh a7, 4(s1)
  lw t0, 4(s1)
  ld t1, 0(s1)
  li s3, 0x80000000
  sw s3, 0(s1)
  lw t2, 0(s1)
  lwu t3, 0(s1)

  // Loads right after stores to the same and neighbouring bytes
  li s4, 0x1111111111111111
  sd s4, 32(s1)
  ld t4, 32(s1)
  sb zero, 35(s1)
  lw t5, 32(s1)
  lbu t6, 36(s1)
  sd t5, 40(s1)
  sd t4, 48(s1)
  ld a0, 40(s1)
  ld a1, 48(s1)
  lhu a2, 46(s1)

  // Negative offsets and a dependent address chain
  addi s5, s1, 64
  sd s1, -8(s5)
  ld s6, -8(s5)
  ld s7, 0(s6)
  addi s8, s6, 24
  ld s9, 0(s8)
  sd s9, -16(s5)
  ld s10, -16(s5)

  // Copy loop over the pattern
  li t0, 4
  mv t1, s0
  addi t2, s1, 128
1:
  ld t3, 0(t1)
  sd t3, 0(t2)
  lw t4, 4(t1)
  sw t4, 40(t2)
  lhu t5, 2(t1)
  sh t5, 80(t2)
  lbu t6, 5(t1)
  sb t6, 100(t2)
  addi t1, t1, 8
  addi t2, t2, 8
  addi t0, t0, -1
  bnez t0, 1b
  addi t2, s1, 128
  ld a0, 0(t2)
  ld a1, 8(t2)
  ld a2, 40(t2)
  ld a3, 80(t2)
  ld a4, 96(t2)

  TEST_PASS

  TEST_DATA
  .balign 8
pattern:
  .dword 0x8081828384858687
  .dword 0x7ffe8001ffff0080
  .dword 0x0102030405060708
  .dword 0xf0e0d0c0b0a09080
scratch:
  .zero 512

  TEST_HOST_WORDS
