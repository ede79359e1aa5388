#include "case.h"

CASE_BEGIN
  li s11, 0

  // every CSR instruction form on the CSRs that keep any value
  li t0, 0x12345678
  csrrw t1, mscratch, t0
  csrrs t2, mscratch, zero
  li t3, 0xff00
  csrrs t4, mscratch, t3
  csrrc t5, mscratch, t0
  fold t1
  fold t2
  fold t4
  fold t5
  csrrwi t1, mscratch, 0x1f
  csrrsi t2, mscratch, 0x0a
  csrrci t3, mscratch, 0x03
  csrrci t4, mscratch, 0
  csrrsi t5, mscratch, 0
  csrr t6, mscratch
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  fold t6
  csrw mscratch, zero
  csrrw zero, mscratch, t0
  csrr t1, mscratch
  fold t1

  li t0, 0xdeadbeef
  csrrw t1, mtval, t0
  csrrw t2, mcause, t0
  csrrc t3, mcause, t0
  csrrs t4, mtval, zero
  fold t1
  fold t2
  fold t3
  fold t4

  // mepc and mtvec with aligned values, mtvec also vectored
  la t0, trap_entry
  csrrw t1, mepc, t0
  csrr t2, mepc
  csrrsi t3, mtvec, 1
  csrr t4, mtvec
  csrrci t5, mtvec, 1
  csrr t6, mtvec
  sub t2, t2, t0
  sub t4, t4, t0
  sub t6, t6, t0
  fold t2
  fold t4
  fold t6

  // the interrupt enables and the mstatus bits that machine mode alone defines
  li t0, 0x888
  csrrw t1, mie, t0
  csrrc t2, mie, t0
  csrrsi t3, mie, 8
  csrr t4, mie
  csrw mie, zero
  fold t1
  fold t2
  fold t3
  fold t4
  csrr t1, mstatus
  csrrsi t2, mstatus, MSTATUS_MIE
  csrrci t3, mstatus, MSTATUS_MIE
  li t0, 0x80
  csrrs t4, mstatus, t0
  csrrc t5, mstatus, t0
  csrr t6, mstatus
  fold t1
  fold t2
  fold t3
  fold t4
  fold t5
  fold t6

  // constants and the counters, whose values the programs only difference
  csrr t1, mhartid
  csrr t2, mvendorid
  fold t1
  fold t2
  csrr t1, minstret
  nop
  nop
  csrr t2, minstret
  sub t3, t2, t1
  la t0, counter_delta
  sw t3, 0(t0)
  li t0, 0x1000
  csrw minstret, t0
  csrw minstreth, zero
  csrr t4, minstreth
  li t1, 0
  li t2, 0
  li t3, 0
  li t4, 0

  la t0, results
  sw s11, 0(t0)
  CASE_END

  .data
results:
  .word 0

  .section .timing, "aw"
counter_delta:
  .word 0
