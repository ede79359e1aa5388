#include "case.h"

/* Sixteen frames, each timed with mcycle. The frame work is fixed, and the cycle counts
   only go to the timing section, so the final state does not depend on timing. */

CASE_BEGIN
  la s0, frame
  la s1, times
  li s2, 16
  li s11, 0

frame_loop:
  csrr s3, mcycle
  csrr s4, mcycleh

  // frame work: scale and accumulate the frame buffer
  li t0, 32
  mv t1, s0
1:
  lw t2, 0(t1)
  slli t3, t2, 1
  xor t3, t3, s2
  sw t3, 0(t1)
  fold t3
  addi t1, t1, 4
  addi t0, t0, -1
  bnez t0, 1b

  csrr t4, mcycle
  sub t4, t4, s3
  sw t4, 0(s1)
  sw s4, 4(s1)
  addi s1, s1, 8
  addi s2, s2, -1
  bnez s2, frame_loop

  // the frame checksum goes to memory, the cycle counts leave the registers
  la t0, checksum
  sw s11, 0(t0)
  li s3, 0
  li s4, 0
  li t4, 0
  CASE_END

  .data
frame:
  random_words 32, 4242
checksum:
  .word 0

  .section .timing, "aw"
times:
  .space 16 * 8
