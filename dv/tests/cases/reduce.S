// Band statistics with sum, min and max reductions at every SEW, widening sums and vmv scalar moves
#include "case.h"

CASE_BEGIN
  la a1, data
  la t6, mask_bits

  // bytes
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  vle8.v v0, (t6)
  vle8.v v1, (a1)
  vmv.v.i v2, 3
  vredsum.vs v3, v1, v2
  vredmaxu.vs v4, v1, v2
  vredmax.vs v5, v1, v2
  vredminu.vs v6, v1, v2
  vredmin.vs v7, v1, v2, v0.t
  vmv.x.s s0, v7
  vwredsumu.vs v8, v1, v2
  vwredsum.vs v9, v1, v2, v0.t

  // halfwords at LMUL 4
  li a0, 200
  vsetvli t0, a0, e16, m4, tu, mu
  vle16.v v12, (a1)
  vmv.s.x v16, a0
  vredsum.vs v17, v12, v16
  vredmax.vs v18, v12, v16, v0.t
  vredminu.vs v19, v12, v16
  vwredsumu.vs v20, v12, v16
  vwredsum.vs v21, v12, v16
  vmv.x.s s1, v12
  vredsum.vs v0, v12, v16, v0.t

  // words at LMUL 8
  li a0, 100
  vsetvli t0, a0, e32, m8, tu, mu
  vle32.v v24, (a1)
  li t1, -1
  vmv.s.x v22, t1
  vredsum.vs v23, v24, v22
  vredmin.vs v1, v24, v22
  vredmaxu.vs v2, v24, v22
  vmv.x.s s2, v24

  // widening sums over a whole LMUL 8 group
  li a0, 256
  vsetvli t0, a0, e16, m8, tu, mu
  vle16.v v8, (a1)
  vwredsumu.vs v3, v8, v22
  vwredsum.vs v4, v8, v22, v0.t

  // vl of zero writes nothing, vmv.x.s still reads
  vsetivli t0, 0, e16, m1, tu, mu
  vredsum.vs v3, v12, v16
  vmv.s.x v4, t1
  vmv.x.s s3, v12
  vsetivli t0, 1, e8, m1, tu, mu
  vmv.x.s s4, v1
  vmv.s.x v5, t1
  CASE_END

  .data
data: random_words 128, 888
mask_bits: random_bytes 64, 889
