  .section .text.start
  .globl _start
_start:
  la sp, stack_top
  call main

  // write the data and bss image to stdout so that stores are compared too
  mv s0, a0
  li a0, 1
  la a1, __data_start
  la a2, __dump_end
  sub a2, a2, a1
  li a7, 64
  ecall
  mv a0, s0
  li a7, 93
  ecall

  .section .stack, "aw", @nobits
  .balign 16
  .space 4096
stack_top:
