#include "case.h"

  .section .text.start
  .globl _start
_start:
  // the reference simulator's boot code leaves values in a few registers
  .irp reg, 1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
    li x\reg, 0
  .endr
  la t0, trap_entry
  csrw mtvec, t0
  // the reference simulator resets mstatus.MPP to 0, the core contract to 3
  li t0, 0x1800
  csrs mstatus, t0
  la sp, __stack_top
  call main

  // a0 zero passes
  li t0, FINISH_PASS
  beqz a0, 1f
  slli t0, a0, 16
  li t1, FINISH_FAIL
  or t0, t0, t1
1:
  li t1, FINISHER
  .globl finish
finish:
  sw t0, 0(t1)
  .globl halt
halt:
  j halt

  // programs that expect traps define their own handler
  .weak trap_entry
trap_entry:
  csrr a0, mcause
  addi a0, a0, 0x100
  li t0, FINISHER
  slli a0, a0, 16
  li t1, FINISH_FAIL
  or a0, a0, t1
  sw a0, 0(t0)
  j halt
