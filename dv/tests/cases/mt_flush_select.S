// Wrong-path loads, multiplies and FP micro-ops behind fast branches

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, values
  li s1, 7
  li s2, 13
  fmv.d.x f1, s1
  li s4, 150

  // Each branch resolves quickly, the micro-ops behind it are ready at once
1:
  .irp offset, 0, 8, 16, 24
  bnez s1, 2f
  ld a0, \offset(s0)
  mul a1, s1, s2
  fsgnj.d f2, f1, f1
2:
  ld a2, \offset(s0)
  mul a3, s2, s2
  fsgnjn.d f3, f1, f1
  add a4, a2, a3
  beqz s2, 3f
  mul a5, a4, s1
  ld a6, \offset+32(s0)
  fmv.d.x f4, a4
3:
  add a7, a5, a6
  .endr
  addi s4, s4, -1
  bnez s4, 1b

  TEST_PASS

  TEST_DATA
  .balign 64
values:
  .rept 8
  .dword 0x0fedcba987654321
  .endr

  TEST_HOST_WORDS
