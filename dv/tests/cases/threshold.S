// Cloud and shadow thresholding of a 16-bit band with compares, masked updates and vmerge
#include "case.h"

CASE_BEGIN
  la a1, band
  la a2, reference
  la a3, result
  li a0, 48
  vsetvli t0, a0, e16, m1, tu, mu
  vle16.v v2, (a1)
  vle16.v v3, (a2)

  // bright pixels clamp to a ceiling
  li t1, 0xc000
  vmsgtu.vx v0, v2, t1
  li t2, 0xbfff
  vmerge.vxm v4, v2, t2, v0
  vse16.v v4, (a3)

  // dark pixels against the reference band
  vmslt.vv v0, v2, v3
  vmerge.vvm v5, v2, v3, v0
  vmerge.vim v6, v2, -1, v0
  vadd.vi v7, v2, 1, v0.t
  vmv.v.v v8, v3
  vsub.vv v8, v8, v2, v0.t
  addi a3, a3, 96
  vse16.v v5, (a3)

  // more compare forms, some masked
  vmsle.vi v10, v2, 7
  vmseq.vi v11, v2, 0
  vmsne.vx v12, v2, t1
  vmsleu.vv v13, v2, v3
  vmsltu.vx v14, v3, t1
  vmsgt.vi v15, v2, -3
  vmsgtu.vi v16, v3, 15
  vmseq.vv v17, v2, v2
  vmsle.vv v18, v3, v2, v0.t
  vmsne.vv v19, v2, v3, v0.t
  vmslt.vx v0, v2, t2, v0.t

  // store the masks as bytes
  vsetivli t0, 8, e8, m1, ta, ma
  addi a3, a3, 96
  vse8.v v10, (a3)
  vse8.v v18, (a3)

  // byte pixels, a mask from memory, compares at e8 and e32
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  la t3, mask_bits
  vle8.v v0, (t3)
  vle8.v v20, (a1)
  vmv.v.i v21, 5
  vmv.v.x v22, t1
  vmsgtu.vi v21, v20, 12, v0.t
  vmerge.vxm v23, v20, a0, v0
  li a0, 16
  vsetvli t0, a0, e32, m1, tu, mu
  vle32.v v24, (a2)
  vmsgt.vx v25, v24, t1
  vmslt.vi v26, v24, 0
  CASE_END

  .data
band: random_halves 64, 31
reference: random_halves 64, 47
mask_bits: random_bytes 8, 9

  .bss
result: .space 512
