#ifndef CASE_H
#define CASE_H

/* Pseudo-random tables are expanded by the assembler, so every build holds the same data. */
.macro random_bytes count, seed
  .set rng_state, \seed
  .rept \count
    .set rng_state, (rng_state * 1103515245 + 12345) & 0x7fffffff
    .byte (rng_state >> 16) & 0xff
  .endr
.endm

.macro random_halves count, seed
  .set rng_state, \seed
  .rept \count
    .set rng_state, (rng_state * 1103515245 + 12345) & 0x7fffffff
    .half (rng_state >> 15) & 0xffff
  .endr
.endm

.macro random_words count, seed
  .set rng_state, \seed
  .rept \count
    .set rng_state, (rng_state * 1103515245 + 12345) & 0x7fffffff
    .set rng_high, (rng_state >> 15) & 0xffff
    .set rng_state, (rng_state * 1103515245 + 12345) & 0x7fffffff
    .word (rng_high << 16) | ((rng_state >> 15) & 0xffff)
  .endr
.endm

.macro ramp_halves count, start, step
  .set ramp_value, \start
  .rept \count
    .half ramp_value & 0xffff
    .set ramp_value, ramp_value + \step
  .endr
.endm

#define CASE_BEGIN .text; .globl main; main:
#define CASE_END li a0, 0; ret

#endif
