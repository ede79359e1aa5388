#ifndef CASE_H
#define CASE_H

#define FINISHER 0x00100000
#define FINISH_PASS 0x5555
#define FINISH_FAIL 0x3333
#define CLINT_BASE 0x02000000
#define CLINT_MSIP CLINT_BASE
#define CLINT_MTIMECMP 0x02004000
#define CLINT_MTIME 0x0200bff8

#define MSTATUS_MIE 0x8
#define MIE_MSIE 0x8

#ifdef __ASSEMBLER__

/* Pseudo-random tables are expanded by the assembler, so every build holds the same data. */
.macro random_words count, seed
  .set rng_state, \seed
  .rept \count
    .set rng_state, (rng_state * 1103515245 + 12345) & 0x7fffffff
    .set rng_high, (rng_state >> 15) & 0xffff
    .set rng_state, (rng_state * 1103515245 + 12345) & 0x7fffffff
    .word (rng_high << 16) | ((rng_state >> 15) & 0xffff)
  .endr
.endm

/* Folds a register into the checksum in s11 */
.macro fold reg
  xor s11, s11, \reg
  slli t6, s11, 5
  srli s11, s11, 27
  or s11, s11, t6
.endm

#define CASE_BEGIN .text; .globl main; main:
#define CASE_END li a0, 0; ret

#endif
#endif
