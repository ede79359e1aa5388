#include "case.h"

CASE_BEGIN
  la s0, operands
  la s1, results
  li s2, 24
  li s11, 0

  // every operand pair through the register and immediate forms
loop:
  lw a0, 0(s0)
  lw a1, 4(s0)
  add t0, a0, a1
  sub t1, a0, a1
  xor t2, a0, a1
  or t3, a0, a1
  and t4, a0, a1
  sll t5, a0, a1
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  srl t0, a0, a1
  sra t1, a0, a1
  slt t2, a0, a1
  sltu t3, a0, a1
  slt t4, a1, a0
  sltu t5, a1, a0
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  addi t0, a0, -2048
  addi t1, a0, 2047
  xori t2, a0, -1
  ori t3, a0, 0x555
  andi t4, a0, -256
  slti t5, a0, -1
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  sltiu t0, a0, -1
  sltiu t1, a0, 1
  slli t2, a0, 31
  srli t3, a0, 31
  srai t4, a0, 31
  srai t5, a0, 7
  fold t0
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  sw s11, 0(s1)
  addi s1, s1, 4
  addi s0, s0, 4
  addi s2, s2, -1
  bnez s2, loop

  // upper immediates and writes to x0
  lui t0, 0xfffff
  lui t1, 0x80000
  auipc t2, 0
  auipc t3, 0xfffff
  sub t2, t3, t2
  add zero, t0, t1
  addi zero, zero, 1
  fold t0
  fold t1
  fold t2
  fold zero
  sw s11, 0(s1)
  CASE_END

  .data
operands:
  .word 0, 1, -1, 0x7fffffff, 0x80000000, 31, 32, 33, -32, 0x55555555, 0xaaaaaaaa
  random_words 14, 7
results:
  .space 4 * 25
