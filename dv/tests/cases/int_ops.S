// Single-width integer operations in every operand form at each SEW, some masked with short vl
#include "case.h"

CASE_BEGIN
  la a1, words_a
  la a2, words_b
  la t6, mask_bits
  li t1, 0x81
  li t2, -3

  // bytes
  li a0, 50
  vsetvli t0, a0, e8, m1, tu, mu
  vle8.v v0, (t6)
  vle8.v v1, (a1)
  vle8.v v2, (a2)
  vadd.vv v3, v1, v2
  vadd.vx v4, v1, t1
  vadd.vi v5, v1, -16
  vsub.vv v6, v1, v2, v0.t
  vsub.vx v7, v1, t2
  vrsub.vx v8, v1, t1
  vrsub.vi v9, v1, 15
  vand.vv v10, v1, v2
  vand.vi v11, v1, 12
  vor.vx v12, v1, t1, v0.t
  vxor.vi v13, v1, -1
  vsll.vv v14, v1, v2
  vsrl.vx v15, v1, t2
  vsra.vi v16, v1, 3
  vminu.vv v17, v1, v2
  vmin.vx v18, v1, t2
  vmaxu.vx v19, v1, t1, v0.t
  vmax.vv v20, v1, v2

  // halfwords at LMUL 2
  li a0, 70
  vsetvli t0, a0, e16, m2, tu, mu
  vle16.v v2, (a1)
  vle16.v v4, (a2)
  vsll.vi v6, v2, 15
  vsrl.vv v8, v2, v4
  vsra.vx v10, v2, t1
  vmin.vv v12, v2, v4, v0.t
  vmax.vx v14, v2, t2
  vor.vv v16, v2, v4
  vxor.vx v18, v2, t1, v0.t
  vsub.vv v20, v2, v4
  vmaxu.vv v22, v2, v4
  vminu.vx v24, v2, t1

  // words at LMUL 4
  li a0, 55
  vsetvli t0, a0, e32, m4, tu, mu
  vle32.v v4, (a1)
  vle32.v v8, (a2)
  vadd.vv v12, v4, v8, v0.t
  vsra.vv v16, v4, v8
  vsll.vx v20, v4, t2
  vsrl.vi v24, v4, 31
  vmin.vx v28, v4, t1
  vand.vx v4, v4, t2
  vrsub.vx v8, v8, x0
  la a3, result
  vse32.v v12, (a3)
  CASE_END

  .data
words_a: random_words 64, 501
words_b: random_words 64, 502
mask_bits: random_bytes 64, 503

  .bss
result: .space 256
