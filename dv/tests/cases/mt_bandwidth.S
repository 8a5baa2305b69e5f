// Independent micro-ops for the rename bandwidth target

#include "ysmt_test.h"

// Blocks of eight per thread, set per program in variants.list
#ifndef LOOP_COUNT
#define LOOP_COUNT 200
#endif

  TEST_BEGIN

  la s0, source
  la s1, sink
  li s2, 0x1234
  li s3, 0x55
  li s4, LOOP_COUNT

  // Loop of eight-micro-op blocks: four ALU, two loads, one store, one multiply
  .balign 16
1:
  .irp offset, 0, 8, 16, 24, 32, 40, 48, 56
  addi a0, s2, \offset
  ld a1, \offset(s0)
  xori a2, s3, \offset
  ld a3, \offset+64(s0)
  slli a4, s2, 3
  sd s3, \offset(s1)
  ori a5, s3, \offset
  mul a6, s2, s3
  .endr
  addi s4, s4, -1
  bnez s4, 1b

  TEST_PASS

  TEST_DATA
  .balign 64
source:
  .rept 16
  .dword 0x0123456789abcdef
  .endr
sink:
  .rept 8
  .dword 0
  .endr

  TEST_HOST_WORDS
