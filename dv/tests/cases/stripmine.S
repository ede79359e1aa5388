// Strip-mined dark-current correction over a 300-pixel line with vsetvli
#include "case.h"

#define PIXELS 300

CASE_BEGIN
  // halfword pass: out = max((raw - dark) >> 1, 0)
  la a1, raw
  la a2, dark
  la a3, corrected
  li a0, PIXELS
line16:
  vsetvli t0, a0, e16, m2, ta, ma
  vle16.v v2, (a1)
  vle16.v v4, (a2)
  vssub.vv v6, v2, v4
  vsra.vi v6, v6, 1
  vmax.vx v6, v6, x0
  vse16.v v6, (a3)
  slli t1, t0, 1
  add a1, a1, t1
  add a2, a2, t1
  add a3, a3, t1
  sub a0, a0, t0
  bnez a0, line16

  // word pass over the corrected line, clamped to a window
  la a1, corrected
  la a3, clamped
  li a0, PIXELS / 2
  li t2, 100
  li t3, 20000
line32:
  vsetvli t0, a0, e32, m4, ta, ma
  vle32.v v8, (a1)
  vminu.vx v12, v8, t3
  vmaxu.vx v12, v12, t2
  vmin.vv v16, v8, v12
  vxor.vv v16, v16, v12
  vse32.v v12, (a3)
  slli t1, t0, 2
  add a1, a1, t1
  add a3, a3, t1
  sub a0, a0, t0
  bnez a0, line32

  // byte pass with an odd vl at LMUL 8
  la a1, raw
  li a0, 301
byte8:
  vsetvli t0, a0, e8, m8, ta, ma
  vle8.v v16, (a1)
  vrsub.vi v24, v16, 10
  add a1, a1, t0
  sub a0, a0, t0
  bnez a0, byte8
  CASE_END

  .data
raw: random_halves PIXELS, 1001
dark: random_halves PIXELS, 1002

  .bss
corrected: .space PIXELS * 2
clamped: .space PIXELS * 2
