// Walk-backs ended by a restore while the walker serves other threads

#include "ysmt_test.h"

#ifndef WRONG_PATH
#define WRONG_PATH 120
#endif

#ifndef LOOP_COUNT
#define LOOP_COUNT 3
#endif

#ifndef TRAP_FILL
#define TRAP_FILL 96
#endif

#ifndef TRAP_PAD
#define TRAP_PAD 0
#endif

#ifndef TRAP_BURSTS
#define TRAP_BURSTS 12
#endif

#ifndef START_PAD
#define START_PAD 0
#endif

#ifndef TRAP_MULS
#define TRAP_MULS 0
#endif

// Never-taken forward branches behind the divide, which hold checkpoints until it completes
.macro holders count
  .rept \count
  beqz t0, 91f
91:
  .endr
.endm

// Chain from the divide result into t1, multiplies by one and then additions
.macro chain muls, adds
  mul t1, t0, s4
  .rept \muls - 1
  mul t1, t1, s4
  .endr
  .rept \adds
  addi t1, t1, 1
  .endr
.endm

// Branch A holds the eighth checkpoint and waits for the chain. Branch B, younger
// and without a checkpoint, waits for the divide and is walked back over the
// wrong path behind it, until A is mispredicted and restores its checkpoint.
.macro restored muls, adds
  div t0, s1, s2
  holders 7
  chain \muls, \adds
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

// A misaligned load behind a multiply chain traps at the head with the fill
// behind it in flight, so its full flush walks back a long way. The handler
// resumes behind the fill, which therefore never retires.
.macro burst muls
  la t6, 94f
  mul t2, s1, s4
  .rept \muls - 1 + TRAP_MULS
  mul t2, t2, s4
  .endr
  sub t2, t2, s1
  add t2, t2, s0
  ld a3, 1(t2)
  .rept TRAP_FILL
  nop
  .endr
94:
  .rept TRAP_PAD
  addi s3, s3, 1
  .endr
.endm

  TEST_BEGIN

  la t0, handler
  csrw mtvec, t0
  la s0, buffer
  li s1, 1000003
  li s2, 7
  li s3, 0
  li s4, 1
  li s5, LOOP_COUNT

  // Shift the start against the other threads
  .rept START_PAD
  addi s3, s3, 1
  .endr

loop:
#ifdef TRAPPER
  // Traps whose walk-backs keep the walker busy
  .rept TRAP_BURSTS
  .irp muls, 6, 7, 8, 9
  burst \muls
  .endr
  .endr
#else
  // Restores at every distance from the walk-back of B
  .irp muls, 3, 4, 5, 6, 7, 8
  .irp adds, 0, 1, 2, 3
  restored \muls, \adds
  .endr
  .endr
#endif
  addi s5, s5, -1
  bnez s5, loop

  // Keep the sum
  sd s3, 8(s0)

  TEST_PASS

  // Resume behind the fill of the trapping burst
  .balign 4
handler:
  jr t6

  TEST_DATA
  .balign 8
buffer:
  .dword 0x0123456789abcdef, 0

  TEST_HOST_WORDS
