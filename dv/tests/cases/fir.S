// Four-tap Q15 FIR over a 64-sample line with vmul, vmacc, vsmul and widening multiply
#include "case.h"

CASE_BEGIN
  la a1, samples
  la a2, taps
  la a3, result
  li a0, 64
  vsetvli t0, a0, e16, m2, ta, ma

  // integer FIR with multiply-accumulate
  lh t1, 0(a2)
  vle16.v v2, (a1)
  vmul.vx v8, v2, t1
  lh t1, 2(a2)
  addi t3, a1, 2
  vle16.v v4, (t3)
  vmacc.vx v8, t1, v4
  lh t1, 4(a2)
  addi t3, a1, 4
  vle16.v v4, (t3)
  vmacc.vx v8, t1, v4
  lh t1, 6(a2)
  addi t3, a1, 6
  vle16.v v4, (t3)
  vnmsac.vx v8, t1, v4
  vse16.v v8, (a3)

  // Q15 FIR with vsmul and saturating sums
  csrwi vxrm, 0
  lh t1, 0(a2)
  vsmul.vx v10, v2, t1
  lh t1, 2(a2)
  addi t3, a1, 2
  vle16.v v4, (t3)
  vsmul.vx v12, v4, t1
  vsadd.vv v10, v10, v12
  vsmul.vv v14, v2, v4
  vsadd.vv v10, v10, v14
  addi a3, a3, 128
  vse16.v v10, (a3)

  // full-scale corner: -1 times -1 saturates
  li t2, 0x8000
  vmv.v.x v16, t2
  vsmul.vv v18, v16, v16
  csrr s0, vxsat
  csrwi vxrm, 3
  vsmul.vx v20, v2, t2

  // widening products accumulated in 32 bits, then clipped back
  vwmul.vx v24, v2, t1
  vwmulu.vv v28, v2, v4
  vsetvli t0, a0, e32, m4, ta, ma
  vadd.vv v24, v24, v28
  vsetvli t0, a0, e16, m2, ta, ma
  vnclip.wi v6, v24, 15
  vmulh.vv v8, v2, v4
  vmulhu.vx v10, v2, t1
  vmulhsu.vv v12, v2, v4
  addi a3, a3, 128
  vse16.v v6, (a3)
  CASE_END

  .data
samples: random_halves 72, 4242
taps: .half 0x1000, 0x3000, 0x3000, 0x1000

  .bss
result: .space 512
