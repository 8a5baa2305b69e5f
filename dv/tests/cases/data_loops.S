// Loops with data-dependent branches

#include "ysmt_test.h"

  TEST_BEGIN

  // Sort an array with bubble sort
  la s0, array
  li s1, 16
1:
  addi s1, s1, -1
  beqz s1, 4f
  mv t0, s0
  mv t1, s1
  li t4, 0
2:
  ld t2, 0(t0)
  ld t3, 8(t0)
  bge t3, t2, 3f
  sd t3, 0(t0)
  sd t2, 8(t0)
  li t4, 1
3:
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 2b
  bnez t4, 1b
4:
  ld a0, 0(s0)
  ld a1, 64(s0)
  ld a2, 120(s0)

  // Count Collatz steps of several starting values
  la s2, seeds
  li s3, 5
  li a3, 0
5:
  ld t0, 0(s2)
6:
  li t5, 1
  beq t0, t5, 8f
  andi t1, t0, 1
  beqz t1, 7f
  slli t2, t0, 1
  add t0, t0, t2
  addi t0, t0, 1
  addi a3, a3, 1
  j 6b
7:
  srli t0, t0, 1
  addi a3, a3, 1
  j 6b
8:
  addi s2, s2, 8
  addi s3, s3, -1
  bnez s3, 5b

  // Greatest common divisor with remainders
  li t0, 1071
  li t1, 462
9:
  beqz t1, 10f
  remu t2, t0, t1
  mv t0, t1
  mv t1, t2
  j 9b
10:
  mv a4, t0

  // Population count of a word
  li t0, 0x5a5a00ff0f0f1234
  li a5, 0
11:
  beqz t0, 12f
  addi t1, t0, -1
  and t0, t0, t1
  addi a5, a5, 1
  j 11b
12:

  // Binary search in the sorted array
  la s4, keys
  li s5, 4
  li a6, 0
13:
  ld t6, 0(s4)
  li t0, 0
  li t1, 15
14:
  bgt t0, t1, 16f
  add t2, t0, t1
  srli t2, t2, 1
  slli t3, t2, 3
  add t3, t3, s0
  ld t3, 0(t3)
  beq t3, t6, 17f
  blt t3, t6, 15f
  addi t1, t2, -1
  j 14b
15:
  addi t0, t2, 1
  j 14b
16:
  li t2, -1
17:
  add a6, a6, t2
  addi s4, s4, 8
  addi s5, s5, -1
  bnez s5, 13b

  TEST_PASS

  TEST_DATA
  .balign 8
array:
  .dword 42, -7, 1000, 3, 3, -100000, 77, 0
  .dword 12, 0x7fffffffffffffff, -1, 5, 19, 0x8000000000000000, 64, 8
seeds:
  .dword 27, 12, 6, 1, 9
keys:
  .dword 77, 4, -1, 1000

  TEST_HOST_WORDS
