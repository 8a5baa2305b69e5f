// FP loads, stores, moves and sign injection

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, values
  la s1, scratch

  // Loads of interesting encodings
  fld f1, 0(s0)
  fld f2, 8(s0)
  fld f3, 16(s0)
  fld f4, 24(s0)
  fld f5, 32(s0)
  fld f6, 40(s0)

  // Moves to and from integer registers
  fmv.x.d a0, f1
  fmv.x.d a1, f2
  fmv.x.d a2, f3
  li t0, 0xc00921fb54442d18
  fmv.d.x f7, t0
  fmv.x.d a3, f7
  fmv.d.x f8, zero
  fmv.x.d a4, f8

  // Sign injection of every kind
  fsgnj.d f10, f1, f2
  fsgnj.d f11, f2, f1
  fsgnjn.d f12, f1, f1
  fsgnjn.d f13, f2, f3
  fsgnjx.d f14, f2, f2
  fsgnjx.d f15, f3, f7
  fmv.d f16, f4
  fneg.d f17, f4
  fabs.d f18, f7
  fsgnj.d f19, f5, f7
  fsgnjn.d f20, f6, f6
  fsgnjx.d f21, f6, f7

  // Dependent FP chain
  fsgnjn.d f22, f1, f1
  fsgnjn.d f22, f22, f22
  fsgnjx.d f22, f22, f7
  fsgnj.d f22, f22, f17
  fmv.x.d a5, f22
  xori a5, a5, 1
  fmv.d.x f23, a5
  fsgnjn.d f23, f23, f23
  fmv.x.d a6, f23

  // Stores and reloads through both register classes
  fsd f10, 0(s1)
  fsd f12, 8(s1)
  fsd f21, 16(s1)
  ld a0, 0(s1)
  ld a1, 8(s1)
  lw a2, 20(s1)
  sd t0, 24(s1)
  fld f24, 24(s1)
  fsgnjx.d f25, f24, f24
  fsd f25, 32(s1)
  fld f26, 32(s1)
  fmv.x.d a7, f26

  // Loop mixing FP and integer work
  li t1, 6
  fmv.d f27, f1
1:
  fsgnjn.d f27, f27, f27
  fmv.x.d t2, f27
  srli t2, t2, 1
  fmv.d.x f28, t2
  fsd f28, 40(s1)
  fld f27, 40(s1)
  addi t1, t1, -1
  bnez t1, 1b
  fmv.x.d t3, f27

  TEST_PASS

  TEST_DATA
  .balign 8
values:
  .dword 0x3ff0000000000000
  .dword 0x8000000000000000
  .dword 0x7ff8000000000001
  .dword 0xfff0000000000000
  .dword 0x000fffffffffffff
  .dword 0xffffffffffffffff
scratch:
  .zero 64

  TEST_HOST_WORDS
