#include "case.h"

// Word accesses to the CLINT mixed with ordinary loads and stores, with interrupts disabled
CASE_BEGIN
  la s0, buffer
  li s1, CLINT_MTIMECMP
  li s2, CLINT_MSIP
  li s11, 0

  li t2, 6
1:
  // compare register written and read back
  li t0, 0x13579bdf
  mul t0, t0, t2
  sw t0, 0(s1)
  sw t2, 4(s1)
  lw a0, 0(s1)
  lw a1, 4(s1)
  fold a0
  fold a1
  // ordinary stores between I/O accesses
  sw a0, 0(s0)
  sw a1, 4(s0)
  lw a2, 0(s0)
  fold a2
  // the software interrupt pending bit set and cleared
  li t1, 1
  sw t1, 0(s2)
  lw a3, 0(s2)
  sw zero, 0(s2)
  lw a4, 0(s2)
  fold a3
  fold a4
  addi s0, s0, 8
  addi t2, t2, -1
  bnez t2, 1b

  // a load of the timer, whose value depends on timing
  li t0, CLINT_MTIME
  lw t1, 0(t0)
  la t0, timer_value
  sw t1, 0(t0)
  li t1, 0
  li t0, -1
  sw t0, 0(s1)
  sw t0, 4(s1)
  la t0, checksum
  sw s11, 0(t0)
  CASE_END

  .data
buffer:
  .space 48
checksum:
  .word 0

  .section .timing, "aw"
timer_value:
  .word 0
