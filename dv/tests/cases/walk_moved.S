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

// Chain from the divide result into t1: multiplies by one, then additions. Few
// micro-ops wait in the issue queues, so the wrong path behind B is renamed
// while the divide runs.
.macro chain muls, adds
  mul t1, t0, s4
  .rept \muls - 1
  mul t1, t1, s4
  .endr
  .rept \adds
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
.macro moved muls, adds
  div t0, s1, s2
  holders 8
  chain \muls, \adds
  pair
.endm

// A holds the eighth checkpoint, so its mispredict restores it and ends the walk-back
.macro restored muls, adds
  div t0, s1, s2
  holders 7
  chain \muls, \adds
  pair
.endm

// A misaligned load older than A reaches the head while B is walked back. Its
// exception moves the walk-back, and in one of the chain lengths it is chosen in
// the cycle in which A resolves, which drops A's restore.
.macro trapped muls, adds
  div t0, s1, s2
  mul t2, t0, x0
  mul t2, t2, x0
  mul t2, t2, x0
  add t2, t2, s0
  ld a3, 1(t2)
  holders 7
  chain \muls, \adds
  pair
.endm

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li s1, 1000003
  li s2, 7
  li s3, 0
  li s4, 1

  .irp muls, 3, 5, 7
  moved \muls, 0
  .endr
  .irp muls, 3, 4, 5, 6, 7, 8
  .irp adds, 0, 1, 2, 3
  restored \muls, \adds
  .endr
  .endr
  .irp muls, 2, 3, 4, 5
  .irp adds, 0, 1, 2, 3
  trapped \muls, \adds
  .endr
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
