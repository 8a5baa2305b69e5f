// Walk-backs moved by an older mispredict or exception, ended by a restore, and
// paused by a restore that an exception of the same cycle drops

#include "ysmt_test.h"

#ifndef WRONG_PATH
#define WRONG_PATH 120
#endif

// Never-taken forward branches behind the divide, which hold checkpoints until it completes
.macro holders count
  .rept \count
  beqz t0, 91f
91:
  .endr
.endm

// Chain of additions from the divide result into t1
.macro chain length
  mv t1, t0
  .rept \length
  addi t1, t1, 1
  .endr
.endm

// Branch A (older, waits for the chain) and branch B (younger, waits for the divide) are
// both taken forward branches, so both are mispredicted. B resolves first and is walked
// back over the wrong path behind it, then A moves or ends that walk-back.
.macro pair
  bnez t1, 92f
  bnez t0, 93f
  .rept WRONG_PATH
  nop
  .endr
93:
  .rept 8
  nop
  .endr
92:
  add s3, s3, t1
  fence
.endm

// A holds no checkpoint, so its mispredict moves the walk-back of B
.macro moved length
  div t0, s1, s2
  holders 8
  chain \length
  pair
.endm

// A holds the eighth checkpoint, so its mispredict restores it and ends the walk-back
.macro restored length
  div t0, s1, s2
  holders 7
  chain \length
  pair
.endm

// A misaligned load older than A reaches the head while B is walked back. Its
// exception moves the walk-back, and in one of the lengths it is chosen in the
// cycle in which A resolves, which drops A's restore.
.macro trapped length
  div t0, s1, s2
  mv t2, t0
  .rept 6
  addi t2, t2, 1
  .endr
  and t2, t2, x0
  add t2, t2, s0
  ld a3, 1(t2)
  holders 7
  chain \length
  pair
.endm

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li s1, 1000003
  li s2, 7
  li s3, 0

  moved 14
  moved 18
  moved 22
  restored 14
  restored 18
  restored 22
  .irp length, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26
  trapped \length
  .endr

  // Keep the sum
  sd s3, 8(s0)

  TEST_PASS

  // Skip the trapping load
  .balign 4
handler:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  jr t5

  TEST_DATA
  .balign 8
buffer:
  .dword 0x0123456789abcdef, 0

  TEST_HOST_WORDS
