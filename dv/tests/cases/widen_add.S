// Widening adds and subtracts of byte and halfword pixels, and narrowing shifts back
#include "case.h"

CASE_BEGIN
  la a1, pixels8
  la a2, offsets8
  la a3, result

  // bytes to halfwords
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  vle8.v v1, (a1)
  vle8.v v2, (a2)
  vwaddu.vv v4, v1, v2
  vwadd.vv v6, v1, v2
  li t1, -100
  vwadd.vx v8, v1, t1
  vwsubu.vx v10, v1, t1
  vwsub.vv v12, v2, v1
  vwaddu.wv v4, v4, v1
  vwsub.wx v6, v6, t1
  vwsubu.wv v14, v8, v2
  vwadd.wv v16, v6, v2
  vsetvli t0, a0, e16, m2, ta, ma
  vse16.v v4, (a3)
  addi a3, a3, 128
  vse16.v v16, (a3)

  // masked widening at LMUL 2
  li a0, 100
  vsetvli t0, a0, e8, m2, tu, mu
  la t2, mask_bits
  vle8.v v0, (t2)
  vle8.v v18, (a1)
  vle8.v v20, (a2)
  vmv.v.i v24, 0
  vmv.v.i v26, 0
  vwaddu.vv v24, v18, v20, v0.t
  vwsub.vx v28, v18, t1, v0.t

  // halfwords to words
  li a0, 32
  vsetvli t0, a0, e16, m4, ta, ma
  la t3, pixels16
  vle16.v v4, (t3)
  vwadd.vv v8, v4, v4
  vwaddu.wx v16, v8, t1
  vwsub.wv v8, v8, v4

  // narrowing shifts back to halfwords
  vnsrl.wi v4, v16, 3
  li t4, 20
  vnsra.wx v28, v8, t4
  vnsrl.wv v12, v16, v4
  vsetvli t0, a0, e32, m8, ta, ma
  addi a3, a3, 128
  vse32.v v16, (a3)
  CASE_END

  .data
pixels8: random_bytes 128, 61
offsets8: random_bytes 128, 62
pixels16: random_halves 128, 63
mask_bits: random_bytes 16, 64

  .bss
result: .space 1024
