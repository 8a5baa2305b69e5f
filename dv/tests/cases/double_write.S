// One register written twice in a group with a mispredict in slot 2

#include "ysmt_test.h"

// The front end forms a group from one aligned 16-byte fetch block, so each
// block below starts at a 16-byte boundary and holds its branch in slot 2.

  TEST_BEGIN

  li s0, 12
  li a0, 1
  li a2, 0
  j 1f

  // Block A: slots 0 and 1 write a0, slot 2 branches on the second value
  .balign 16
1:
  addi a0, a0, 3
  slli a0, a0, 1
  andi t0, a0, 4
  nop
  .balign 16
block_a:
  addi a0, a0, 1          // slot 0
  xori a0, a0, 0x55       // slot 1
  bnez t0, 2f             // slot 2, taken on alternate iterations
  addi a0, a0, 100        // slot 3, wrong path when taken
  add a2, a2, a0
  addi a2, a2, 1
  j 3f
  nop
2:
  add a2, a2, a0
  sub a2, a2, a0
  sub a2, a2, a0
  addi a0, a0, -7
3:
  andi a0, a0, 0x3ff
  addi s0, s0, -1
  bnez s0, 1b

  // Block B: the branch reads the register written twice before it
  li s0, 10
  li a1, 0
4:
  srli t1, s0, 1
  andi t1, t1, 1
  nop
  nop
  .balign 16
block_b:
  addi a1, t1, 1          // slot 0
  add a1, a1, a1          // slot 1
  bltu a1, s1, 5f         // slot 2, wait for s1 below
  addi a1, a1, 0x700      // slot 3
  addi a3, a1, 1
  j 6f
  nop
  nop
5:
  addi a3, a1, 2
  mv a1, a3
6:
  add s2, s2, a1
  addi s1, s0, -5
  slli s1, s1, 1
  addi s0, s0, -1
  bnez s0, 4b

  // Block C: slot 0 and slot 3 write the same register, branch in slot 2
  li s0, 8
7:
  andi t2, s0, 2
  nop
  .balign 16
block_c:
  addi a4, s0, 9          // slot 0
  mul a5, a4, a4          // slot 1
  beqz t2, 8f             // slot 2
  addi a4, a4, -3         // slot 3
8:
  add s3, s3, a4
  add s3, s3, a5
  addi s0, s0, -1
  bnez s0, 7b

  // Block D: a divide feeds the branch so the wrong path runs long
  li s0, 6
  li s4, 1000
9:
  div t3, s4, s0
  andi t3, t3, 1
  nop
  nop
  .balign 16
block_d:
  addi a6, a6, 1          // slot 0
  addi a6, a6, 1          // slot 1
  bnez t3, 10f            // slot 2
  addi a6, a6, 1          // slot 3
  addi a6, a6, 1
  mv a7, a6
  addi a6, a6, 1
  addi a6, a6, 1
10:
  add s5, s5, a6
  addi s0, s0, -1
  bnez s0, 9b

  TEST_PASS

  TEST_HOST_WORDS
