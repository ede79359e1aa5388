#include "case.h"

CASE_BEGIN
  la s0, operands
  la s1, results
  li s2, 22
  li s11, 0

  // each pair in both orders, so zero divisors and the overflow pair come up
loop:
  lw a0, 0(s0)
  lw a1, 4(s0)
  mul t0, a0, a1
  mulh t1, a0, a1
  mulhsu t2, a0, a1
  mulhu t3, a0, a1
  mulhsu t4, a1, a0
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  div t0, a0, a1
  divu t1, a0, a1
  rem t2, a0, a1
  remu t3, a0, a1
  div t4, a1, a0
  rem t5, a1, a0
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  sw t0, 0(s1)
  sw t2, 4(s1)
  addi s1, s1, 8
  addi s0, s0, 4
  addi s2, s2, -1
  bnez s2, loop

  // the corner cases one by one
  li a0, 0x80000000
  li a1, -1
  div t0, a0, a1
  rem t1, a0, a1
  divu t2, a0, a1
  remu t3, a0, a1
  div t4, a0, zero
  rem t5, a0, zero
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  divu t0, a1, zero
  remu t1, a1, zero
  mulh t2, a0, a0
  mulhu t3, a1, a1
  mul t4, a1, a1
  div zero, a0, a1
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  sw s11, 0(s1)
  CASE_END

  .data
operands:
  .word 0, 7, -7, 0, 0x80000000, -1, 0x7fffffff, 3, -3, 2, 0x80000001, 1
  random_words 11, 1234
results:
  .space 8 * 22 + 4
