// Normalised-difference index of two 12-bit bands: difference and sum, widened scale and narrowing clips
#include "case.h"

CASE_BEGIN
  la a1, band_nir
  la a2, band_red
  la a3, index
  li a0, 64
  csrwi vxrm, 0

  // 12-bit reflectance
  vsetvli t0, a0, e16, m2, ta, ma
  vle16.v v2, (a1)
  vle16.v v4, (a2)
  li t1, 0x0fff
  vand.vx v2, v2, t1
  vand.vx v4, v4, t1

  // difference and sum
  vssub.vv v6, v2, v4
  vsaddu.vv v8, v2, v4
  vsrl.vi v10, v8, 6
  vmaxu.vx v10, v10, x0
  vor.vi v10, v10, 1

  // widen the difference, scale it and clip back to 16 bits
  vwadd.vx v12, v6, x0
  vsetvli t0, a0, e32, m4, ta, ma
  vsll.vi v12, v12, 7
  vsetvli t0, a0, e16, m2, ta, ma
  li t2, 5
  vnclip.wx v16, v12, t2
  vse16.v v16, (a3)

  // clip to a signed byte index
  vsetvli t0, a0, e8, m1, ta, ma
  vnclip.wi v18, v16, 4
  addi a3, a3, 128
  vse8.v v18, (a3)
  csrwi vxrm, 2
  vnclip.wi v19, v16, 4
  addi a3, a3, 64
  vse8.v v19, (a3)

  // unsigned brightness byte
  vnclipu.wi v20, v8, 5
  addi a3, a3, 64
  vse8.v v20, (a3)
  csrr s0, vcsr
  CASE_END

  .data
band_nir: random_halves 64, 101
band_red: random_halves 64, 202

  .bss
index: .space 512
