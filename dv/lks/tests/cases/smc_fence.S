#include "case.h"

// Code written as data and run after FENCE.I
#define ADDI_A0_A0 0x00050513
#define RET 0x00008067

CASE_BEGIN
  mv s10, ra
  la s0, patch
  li s11, 0
  li a0, 0

  // a new immediate for every pass through the same routine
  li s1, 0
1:
  slli t0, s1, 20
  li t1, ADDI_A0_A0
  or t0, t0, t1
  sw t0, 0(s0)
  li t1, RET
  sw t1, 4(s0)
  fence.i
  jalr ra, 0(s0)
  fold a0
  addi s1, s1, 1
  li t2, 10
  bne s1, t2, 1b

  // code that was fetched before it is overwritten
  la s2, routine
  jalr ra, 0(s2)
  fold a0
  li t0, 0x7ff00513
  sw t0, 0(s2)
  fence.i
  jalr ra, 0(s2)
  fold a0

  // overwrite the next instruction in line
  la t0, 2f
  li t1, 0x00150513
  sw t1, 0(t0)
  fence.i
2:
  addi a0, a0, 64
  fold a0

  la t0, checksum
  sw s11, 0(t0)
  mv ra, s10
  CASE_END

  .data
  .balign 16
patch:
  .space 16
routine:
  addi a0, a0, 5
  ret
checksum:
  .word 0
