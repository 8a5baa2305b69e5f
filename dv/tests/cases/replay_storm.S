// Long dependent chains behind loads, for a replay storm on one thread

#include "ysmt_test.h"

  TEST_BEGIN

  la s0, ring
  li s1, 160
  li a0, 0
  li a1, 0
1:
  // Follow the ring and build chains on every loaded value
  ld t0, 0(s0)
  ld t1, 8(s0)
  add t2, t1, t1
  xor t3, t2, t1
  addi t4, t3, 3
  mul t5, t4, t1
  add a0, a0, t5
  ld t6, 8(t0)
  add a1, a1, t6
  sub a2, a1, a0
  slli a3, a2, 2
  ld a4, 0(t0)
  ld a5, 8(a4)
  add a0, a0, a5
  sd a2, 16(s0)
  mv s0, t0
  addi s1, s1, -1
  bnez s1, 1b

  // Fold the chains into one checked value
  add a0, a0, a1
  add a0, a0, a3

  TEST_PASS

  TEST_DATA
  .balign 8
ring:
  .dword ring + 24, 0x11, 0
  .dword ring + 48, 0x22, 0
  .dword ring + 72, 0x33, 0
  .dword ring + 96, 0x44, 0
  .dword ring + 120, 0x55, 0
  .dword ring + 144, 0x66, 0
  .dword ring + 168, 0x77, 0
  .dword ring, 0x88, 0

  TEST_HOST_WORDS
