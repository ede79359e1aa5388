#include "case.h"

// The loop raises the software interrupt through the CLINT's msip and spins until the handler
// has taken it. The handler uses gp and tp alone.
#define ROUNDS 8

CASE_BEGIN
  la s0, table
  li s1, ROUNDS
  li s11, 0
  li s3, 0
  li t0, MIE_MSIE
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE

round:
  lw a0, 0(s0)
  mul a0, a0, s1
  fold a0
  li t0, CLINT_MSIP
  li t1, 1
  sw t1, 0(t0)

  // spin until the handler has run, counting the turns
  li t2, ROUNDS + 1
  sub t2, t2, s1
1:
  addi s3, s3, 1
  la t0, count
  lw t1, 0(t0)
  bne t1, t2, 1b
  lw a1, 4(s0)
  xor a1, a1, t1
  fold a1
  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, round

  csrci mstatus, MSTATUS_MIE
  csrw mie, zero
  // where the last interrupt was taken depends on timing
  csrw mepc, zero
  la t0, spins
  sw s3, 0(t0)
  li s3, 0
  la t0, checksum
  sw s11, 0(t0)
  CASE_END

  .globl trap_entry
  .balign 4
trap_entry:
  csrr gp, mcause
  li tp, 0x80000003
  bne gp, tp, unexpected
  li tp, CLINT_MSIP
  lw gp, 0(tp)
  beqz gp, spurious
  sw zero, 0(tp)
  // the line must be low before mret, or the interrupt is taken again
2:
  lw gp, 0(tp)
  bnez gp, 2b
  la tp, count
  lw gp, 0(tp)
  addi gp, gp, 1
  sw gp, 0(tp)
  mret
spurious:
  la tp, spurious_count
  lw gp, 0(tp)
  addi gp, gp, 1
  sw gp, 0(tp)
  mret
unexpected:
  li tp, FINISHER
  li gp, (7 << 16) | FINISH_FAIL
  sw gp, 0(tp)
  j halt

  .data
table:
  random_words 2 * ROUNDS, 77
count:
  .word 0
checksum:
  .word 0

  .section .timing, "aw"
spins:
  .word 0
spurious_count:
  .word 0
