#include "case.h"

/* Bus errors: the testbench answers every access to bad_load, bad_store and bad_code with an
   error response. The load and the fetch trap, the handler records the cause and the
   address and steps over them, and the store's error is reported by the controller alone.
   bad_store is never loaded, since a load could take the store from the store buffer. */

CASE_BEGIN
  mv s10, ra
  la s0, bad_load
  la s1, log
  li s11, 0
  li s2, 3

1:
  lw t0, 0(s0)
  fold t0
  la t1, good
  sw s2, 0(t1)
  la t1, bad_store
  sw s2, 0(t1)
  la t1, bad_code
  jalr ra, 0(t1)
  addi s2, s2, -1
  bnez s2, 1b

  la t0, checksum
  sw s11, 0(t0)
  mv ra, s10
  li a0, 0
  ret

  .globl trap_entry
  .balign 4
trap_entry:
  csrr t3, mcause
  csrr t4, mtval
  sw t3, 0(s1)
  sw t4, 4(s1)
  addi s1, s1, 8
  fold t3
  li t5, 1
  beq t3, t5, 2f
  // a load fault: continue after the load
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
2:
  // a fetch fault: return to the caller
  csrw mepc, ra
  mret

  .data
  .balign 16
bad_load:
  .word 0x12345678
bad_store:
  .word 0
good:
  .word 0
checksum:
  .word 0
log:
  .space 12 * 8

  .section .text.bad, "ax"
  .balign 16
bad_code:
  ret
