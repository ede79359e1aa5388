#include "case.h"

CASE_BEGIN
  mv s10, ra
  la s0, operands
  li s2, 20
  li s11, 0
  li s3, 0

  // taken and not-taken outcomes of every condition, counted into a bit pattern
loop:
  lw a0, 0(s0)
  lw a1, 4(s0)
  slli s3, s3, 1
  beq a0, a1, 1f
  ori s3, s3, 1
1:
  slli s3, s3, 1
  bne a0, a1, 1f
  ori s3, s3, 1
1:
  slli s3, s3, 1
  blt a0, a1, 1f
  ori s3, s3, 1
1:
  slli s3, s3, 1
  bge a0, a1, 1f
  ori s3, s3, 1
1:
  slli s3, s3, 1
  bltu a0, a1, 1f
  ori s3, s3, 1
1:
  slli s3, s3, 1
  bgeu a0, a1, 1f
  ori s3, s3, 1
1:
  fold s3
  addi s0, s0, 4
  addi s2, s2, -1
  bnez s2, loop

  // backward branches and calls through jal and jalr
  li s4, 0
  li t0, 5
2:
  addi s4, s4, 3
  addi t0, t0, -1
  bgtz t0, 2b
  jal ra, leaf
  la t1, leaf
  jalr ra, 0(t1)
  la t1, table
  lw t2, 8(t1)
  jalr ra, t2, 0
  jal zero, 3f
  li s4, -1
3:
  fold s4
  la t0, results
  sw s11, 0(t0)
  sw s3, 4(t0)
  sw s4, 8(t0)
  mv ra, s10
  CASE_END

leaf:
  addi s4, s4, 100
  ret
leaf2:
  slli s4, s4, 1
  jr ra

  .data
operands:
  .word 0, 0, 1, -1, 0x7fffffff, 0x80000000, 0x80000000, 5, 5, -7
  random_words 12, 99
table:
  .word leaf, leaf, leaf2
results:
  .space 12
