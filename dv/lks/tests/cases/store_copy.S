#include "case.h"

CASE_BEGIN
  // word copy, unrolled so that stores come back to back
  la t0, source
  la t1, copy_words
  li t2, 32
1:
  lw a0, 0(t0)
  lw a1, 4(t0)
  lw a2, 8(t0)
  lw a3, 12(t0)
  sw a0, 0(t1)
  sw a1, 4(t1)
  sw a2, 8(t1)
  sw a3, 12(t1)
  addi t0, t0, 16
  addi t1, t1, 16
  addi t2, t2, -4
  bnez t2, 1b

  // halfword and byte copies
  la t0, source
  la t1, copy_halves
  li t2, 32
2:
  lhu a0, 0(t0)
  sh a0, 0(t1)
  addi t0, t0, 2
  addi t1, t1, 2
  addi t2, t2, -1
  bnez t2, 2b
  la t0, source
  la t1, copy_bytes
  li t2, 48
3:
  lbu a0, 0(t0)
  sb a0, 0(t1)
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, -1
  bnez t2, 3b

  // a fill burst with no loads between the stores
  la t1, fill
  li a0, 0x5a5a5a5a
  .rept 24
    sw a0, 0(t1)
    addi t1, t1, 4
  .endr

  // overlapping move down by 3 bytes, which reads what it has just written
  la t0, copy_words + 3
  la t1, copy_words
  li t2, 64
4:
  lbu a0, 0(t0)
  sb a0, 0(t1)
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, -1
  bnez t2, 4b

  // store then load of the same word at once
  la t1, fill
  li s11, 0
  li t2, 16
5:
  sw t2, 0(t1)
  lw a0, 0(t1)
  sh t2, 2(t1)
  lw a1, 0(t1)
  sb t2, 1(t1)
  lw a2, 0(t1)
  fold a0
  fold a1
  fold a2
  addi t1, t1, 4
  addi t2, t2, -1
  bnez t2, 5b
  la t0, checksum
  sw s11, 0(t0)
  CASE_END

  .data
source:
  random_words 32, 555
copy_words:
  .space 128
copy_halves:
  .space 64
copy_bytes:
  .space 48
fill:
  .space 96
checksum:
  .word 0
