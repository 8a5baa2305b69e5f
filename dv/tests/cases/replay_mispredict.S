// Load replay shadows that span mispredicts

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, table
  li s1, 16
  li a0, 0
  li a1, 0
1:
  // A load, its dependents, and an independent mispredicted branch in its shadow
  ld t0, 0(s0)
  add t1, t0, t0
  xor t2, t1, a0
  beqz a1, 2f
  add t3, t0, t2
  sd t3, 8(s0)
  mul t4, t3, t1
2:
  add a0, a0, t2

  // A branch on the loaded value, taken on alternate entries
  ld t5, 8(s0)
  andi t6, t0, 1
  bnez t6, 3f
  add a0, a0, t5
  ld t5, 16(s0)
  add a0, a0, t5
3:
  // Dependent loads through the table
  andi t1, t0, 0x38
  add t1, t1, s0
  ld t2, 0(t1)
  add a0, a0, t2
  fld f1, 0(t1)
  fsgnjn.d f2, f1, f1
  fmv.x.d t3, f2
  add a0, a0, t3

  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, 1b

  TEST_PASS

  TEST_DATA
  .balign 8
table:
  .dword 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88
  .dword 0x19, 0x2a, 0x3b, 0x4c, 0x5d, 0x6e, 0x7f, 0x80
  .dword 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08
  .dword 0, 0, 0

  TEST_HOST_WORDS
