#include "case.h"

// The handler logs mcause, mepc and mtval of each trap and returns past the trapping instruction.
CASE_BEGIN
  la s0, log
  li s11, 0

  ecall
  ebreak
  .word 0x00000000
  .word 0xffffffff
  .word 0x0000707f
  // a shift with a reserved funct7 bit
  .word 0x40001013
  // a system instruction outside machine mode's set
  .word 0x10200073
  csrw mvendorid, zero
  ecall

  // a trap with the interrupt enable set shows the MIE and MPIE swap
  csrsi mstatus, MSTATUS_MIE
  ecall
  csrr t0, mstatus
  fold t0
  csrci mstatus, MSTATUS_MIE

  // mret to an address taken from a register
  la t0, 1f
  csrw mepc, t0
  mret
  li s11, -1
1:
  csrr t0, mstatus
  fold t0

  la t0, count
  lw t1, 0(t0)
  fold t1
  la t0, results
  sw s11, 0(t0)
  CASE_END

  .globl trap_entry
  .balign 4
trap_entry:
  csrr t0, mcause
  csrr t1, mepc
  csrr t2, mtval
  csrr t3, mstatus
  sw t0, 0(s0)
  sw t1, 4(s0)
  sw t2, 8(s0)
  sw t3, 12(s0)
  addi s0, s0, 16
  fold t0
  fold t2
  fold t3
  la t4, count
  lw t5, 0(t4)
  addi t5, t5, 1
  sw t5, 0(t4)
  addi t1, t1, 4
  csrw mepc, t1
  mret

  .data
count:
  .word 0
results:
  .word 0
log:
  .space 16 * 12
