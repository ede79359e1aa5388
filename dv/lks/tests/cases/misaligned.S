#include "case.h"

// Misaligned loads and stores trap. The handler checks mcause and mtval against the expected
// values that each access leaves in a3 and a4, and skips the access.
CASE_BEGIN
  la s0, buffer
  li s1, 0
  li a0, 0

  .irp offset, 1, 2, 3
    li a3, 4
    addi a4, s0, \offset
    lw t0, \offset(s0)
  .endr
  .irp offset, 1, 3
    li a3, 4
    addi a4, s0, \offset
    lh t0, \offset(s0)
    li a3, 4
    addi a4, s0, \offset
    lhu t0, \offset(s0)
  .endr
  .irp offset, 1, 2, 3
    li a3, 6
    addi a4, s0, \offset
    sw s0, \offset(s0)
  .endr
  .irp offset, 1, 3
    li a3, 6
    addi a4, s0, \offset
    sh s0, \offset(s0)
  .endr

  // aligned accesses of every width go through
  li a3, -1
  lw t0, 0(s0)
  lh t1, 2(s0)
  lb t2, 3(s0)
  sh t0, 6(s0)
  sb t0, 5(s0)

  // a jump to an address that is not a multiple of 4 traps on the jump
  li a3, 0
  la a4, target
  addi a4, a4, 2
  jr a4
  nop
target:
  nop
  nop

  la t0, count
  sw s1, 0(t0)
  li t1, 13
  beq s1, t1, 1f
  li a0, 2
1:
  ret

  .globl trap_entry
  .balign 4
trap_entry:
  csrr t3, mcause
  csrr t4, mtval
  bne t3, a3, fail
  bne t4, a4, fail
  addi s1, s1, 1
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
fail:
  li a0, 3
  ret

  .data
buffer:
  .word 0x44332211, 0x88776655
count:
  .word 0
