// Band-interleaved pixel gathers with strided and indexed loads and stores, masked and mixed EEW
#include "case.h"

CASE_BEGIN
  la a1, cube
  la a2, out
  la t6, mask_bits

  // one band of a four-band interleaved cube
  li a0, 32
  vsetvli t0, a0, e16, m1, tu, mu
  li t1, 8
  vlse16.v v1, (a1), t1
  addi t2, a1, 6
  vlse16.v v2, (t2), t1
  vsadd.vv v3, v1, v2
  li t3, 4
  vsse16.v v3, (a2), t3

  // negative and zero strides
  addi t2, a1, 248
  li t1, -8
  vlse16.v v4, (t2), t1
  vlse32.v v8, (a1), x0
  vsetvli t0, a0, e32, m1, tu, mu
  li t1, 12
  vlse32.v v6, (a1), t1
  vsetivli t0, 16, e8, m1, tu, mu
  li t1, 3
  vlse8.v v7, (a1), t1
  addi t2, a2, 128
  li t1, -5
  vsse8.v v7, (t2), t1

  // gathers and scatters by index
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  vle8.v v0, (t6)
  la t4, index8
  vle8.v v8, (t4)
  vluxei8.v v9, (a1), v8
  vluxei8.v v10, (a1), v8, v0.t
  addi t2, a2, 256
  vsuxei8.v v9, (t2), v8
  li a0, 32
  vsetvli t0, a0, e16, m2, tu, mu
  la t4, index16
  vle16.v v12, (t4)
  vluxei16.v v14, (a1), v12
  vsuxei16.v v14, (t2), v12, v0.t
  li a0, 16
  vsetvli t0, a0, e32, m1, tu, mu
  la t4, index32
  vle32.v v16, (t4)
  vluxei32.v v17, (a1), v16
  vluxei32.v v16, (a1), v16
  vle32.v v16, (t4)
  addi t2, a2, 512
  vsuxei32.v v17, (t2), v16

  // memory EEW differs from SEW
  li a0, 48
  vsetvli t0, a0, e32, m2, tu, mu
  vle8.v v18, (a1)
  vle16.v v19, (a1), v0.t
  vsetvli t0, a0, e8, m1, tu, mu
  vle32.v v20, (a1)
  vse16.v v20, (a2)
  vse32.v v20, (a2), v0.t

  // masked unit-stride store and reload
  addi t2, a2, 768
  vse8.v v9, (t2), v0.t
  vle8.v v24, (t2)
  CASE_END

  .data
cube: random_halves 256, 4321
mask_bits: random_bytes 64, 4322
index8:
  .set k, 0
  .rept 64
    .byte ((k * 37) % 64) * 2
    .set k, k + 1
  .endr
index16:
  .set k, 0
  .rept 32
    .half ((k * 13) % 32) * 6
    .set k, k + 1
  .endr
index32:
  .set k, 0
  .rept 16
    .word ((k * 5) % 16) * 12
    .set k, k + 1
  .endr

  .bss
  .balign 64
out: .space 1024
