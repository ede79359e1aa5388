// Narrowing clips and averaging adds under each of the four vxrm rounding modes
#include "case.h"

CASE_BEGIN
  la a1, wide16
  la a2, shifts8
  la a3, result
  li s0, 0

mode:
  csrw vxrm, s0

  // 16-bit to 8-bit
  li a0, 64
  vsetvli t0, a0, e8, m1, ta, ma
  vle16.v v2, (a1)
  vle8.v v6, (a2)
  vnclipu.wi v8, v2, 3
  vnclip.wi v9, v2, 5
  vnclip.wv v10, v2, v6
  vnclipu.wv v11, v2, v6
  li t1, 9
  vnclip.wx v12, v2, t1
  vnclipu.wx v13, v2, t1
  vaadd.vv v14, v8, v9
  vaaddu.vv v15, v8, v9
  vasub.vx v16, v8, t1
  vasubu.vv v17, v9, v8
  vse8.v v10, (a3)
  addi a3, a3, 64
  vse8.v v17, (a3)
  addi a3, a3, 64

  // 32-bit to 16-bit
  li a0, 16
  vsetvli t0, a0, e16, m1, tu, mu
  la t2, wide32
  vle32.v v20, (t2)
  vnclip.wi v22, v20, 17
  vnclipu.wi v23, v20, 1
  li t1, 31
  vnclip.wx v24, v20, t1
  vaadd.vx v25, v22, t1
  vasubu.vv v26, v22, v23
  vse16.v v22, (a3)
  addi a3, a3, 32

  addi s0, s0, 1
  li t3, 4
  blt s0, t3, mode
  csrr s1, vxsat
  CASE_END

  .data
wide16: random_halves 64, 77
shifts8: random_bytes 64, 3
wide32: random_words 16, 19

  .bss
result: .space 1024
