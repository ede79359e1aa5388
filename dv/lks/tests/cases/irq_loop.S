#include "case.h"

/* Interrupt-driven loop. Each round raises the software interrupt through the CLINT and
   the external interrupt through the I/O device with interrupts masked, reads the line's
   register back through the I/O window so that the write has been performed, and then
   unmasks: the interrupt is taken right after the csrs in any timing. The handler clears
   the source, reads it back and counts. */

#define IO_DEVICE 0x02100000
#define IO_IRQ 0xC
#define MIE_MEIE 0x800

CASE_BEGIN
  li t0, MIE_MSIE | MIE_MEIE
  csrw mie, t0
  li s0, CLINT_MSIP
  li s1, IO_DEVICE
  la s2, counts
  li s3, 12
  li s11, 0

round:
  li t0, 1
  andi t1, s3, 1
  bnez t1, 1f
  sw t0, 0(s0)
  lw t2, 0(s0)
  j 2f
1:
  sw t0, IO_IRQ(s1)
  lw t2, IO_IRQ(s1)
2:
  csrsi mstatus, MSTATUS_MIE
  nop
  csrci mstatus, MSTATUS_MIE
  // work between interrupts
  li t3, 5
3:
  lw t4, 8(s2)
  addi t4, t4, 3
  sw t4, 8(s2)
  addi t3, t3, -1
  bnez t3, 3b
  addi s3, s3, -1
  bnez s3, round

  lw t0, 0(s2)
  lw t1, 4(s2)
  fold t0
  fold t1
  li a0, 0
  li t2, 6
  beq t0, t2, 4f
  li a0, 1
4:
  beq t1, t2, 5f
  li a0, 2
5:
  csrw mie, zero
  CASE_END

  .globl trap_entry
  .balign 4
trap_entry:
  csrrw sp, mscratch, sp
  la sp, handler_stack
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  csrr t0, mcause
  li t1, 0x80000003
  la t2, counts
  bne t0, t1, 1f
  li t1, CLINT_MSIP
  sw zero, 0(t1)
  lw t1, 0(t1)
  lw t1, 0(t2)
  addi t1, t1, 1
  sw t1, 0(t2)
  j 3f
1:
  li t1, 0x8000000b
  bne t0, t1, 2f
  li t1, IO_DEVICE
  sw zero, IO_IRQ(t1)
  lw t1, IO_IRQ(t1)
  lw t1, 4(t2)
  addi t1, t1, 1
  sw t1, 4(t2)
  j 3f
2:
  // any other trap fails the case
  li t0, FINISHER
  li t1, (0x200 << 16) | FINISH_FAIL
  sw t1, 0(t0)
  j halt
3:
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  csrrw sp, mscratch, sp
  mret

  .data
counts:
  .word 0, 0, 0
  .balign 16
  .space 16
handler_stack:
  .space 16
