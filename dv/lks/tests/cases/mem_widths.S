#include "case.h"

CASE_BEGIN
  la s0, source
  la s1, target
  li s11, 0

  // loads of every width and sign at every lane
  li s2, 16
1:
  lb t0, 0(s0)
  lbu t1, 0(s0)
  lb t2, 3(s0)
  lbu t3, 2(s0)
  lh t4, 0(s0)
  lhu t5, 2(s0)
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  lh t0, 2(s0)
  lhu t1, 0(s0)
  lw t2, 0(s0)
  lb t3, 1(s0)
  lbu t4, 3(s0)
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  addi s0, s0, 4
  addi s2, s2, -1
  bnez s2, 1b

  // stores of every width at every lane, read back as words
  li t0, 0x89abcdef
  sb t0, 0(s1)
  sb t0, 5(s1)
  sb t0, 10(s1)
  sb t0, 15(s1)
  sh t0, 16(s1)
  sh t0, 22(s1)
  sw t0, 24(s1)
  sb zero, 25(s1)
  sh zero, 26(s1)
  li s2, 8
  mv s3, s1
2:
  lw t1, 0(s3)
  fold t1
  addi s3, s3, 4
  addi s2, s2, -1
  bnez s2, 2b

  // negative offsets
  addi s3, s1, 64
  sw t0, -4(s3)
  lh t1, -2(s3)
  lb t2, -1(s3)
  fold t1
  fold t2
  sw s11, 32(s1)
  CASE_END

  .data
source:
  .word 0x80ff7f01, 0x00000000, 0xffffffff, 0x7fff8000
  random_words 12, 3
target:
  .space 64
