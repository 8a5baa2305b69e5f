// Test program macros

#ifndef YSMT_TEST_H
#define YSMT_TEST_H

// Offsets inside the 1 MiB region of a thread
#define DATA_OFFSET 0x80000
#define TOHOST_OFFSET 0xff000

#define MSTATUS_FS_INITIAL 0x2000

// Clear every register and enable the FP unit
#define TEST_BEGIN                                                      \
  .section .text.init, "ax", @progbits;                                 \
  .globl _start;                                                        \
  _start:                                                               \
  li x1, 0; li x2, 0; li x3, 0; li x4, 0; li x5, 0; li x6, 0; li x7, 0; \
  li x8, 0; li x9, 0; li x10, 0; li x11, 0; li x12, 0; li x13, 0;       \
  li x14, 0; li x15, 0; li x16, 0; li x17, 0; li x18, 0; li x19, 0;     \
  li x20, 0; li x21, 0; li x22, 0; li x23, 0; li x24, 0; li x25, 0;     \
  li x26, 0; li x27, 0; li x28, 0; li x29, 0; li x30, 0; li x31, 0;     \
  li t0, MSTATUS_FS_INITIAL;                                            \
  csrs mstatus, t0;                                                     \
  fmv.d.x f0, x0; fmv.d.x f1, x0; fmv.d.x f2, x0; fmv.d.x f3, x0;       \
  fmv.d.x f4, x0; fmv.d.x f5, x0; fmv.d.x f6, x0; fmv.d.x f7, x0;       \
  fmv.d.x f8, x0; fmv.d.x f9, x0; fmv.d.x f10, x0; fmv.d.x f11, x0;     \
  fmv.d.x f12, x0; fmv.d.x f13, x0; fmv.d.x f14, x0; fmv.d.x f15, x0;   \
  fmv.d.x f16, x0; fmv.d.x f17, x0; fmv.d.x f18, x0; fmv.d.x f19, x0;   \
  fmv.d.x f20, x0; fmv.d.x f21, x0; fmv.d.x f22, x0; fmv.d.x f23, x0;   \
  fmv.d.x f24, x0; fmv.d.x f25, x0; fmv.d.x f26, x0; fmv.d.x f27, x0;   \
  fmv.d.x f28, x0; fmv.d.x f29, x0; fmv.d.x f30, x0; fmv.d.x f31, x0;   \
  li t0, 0

// Report the result to the host and spin. The spin jump must follow the
// store directly, because the testbench accepts only that pc after the end.
#define TEST_END_CODE(code)                                             \
  li t6, ((code) << 1) | 1;                                             \
  la t5, tohost;                                                        \
  sd t6, 0(t5);                                                         \
  1: j 1b

#define TEST_PASS TEST_END_CODE(0)

// Host interface words
#define TEST_HOST_WORDS                                                 \
  .section .tohost, "aw", @progbits;                                    \
  .balign 64;                                                           \
  .globl tohost;                                                        \
  tohost: .dword 0;                                                     \
  .balign 64;                                                           \
  .globl fromhost;                                                      \
  fromhost: .dword 0

#define TEST_DATA .section .data, "aw", @progbits

#endif
