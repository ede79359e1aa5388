// Saturating accumulation of eight 64-pixel byte rows with vxsat read and cleared per row
#include "case.h"

CASE_BEGIN
  la a1, rows
  la a2, flags
  li a4, 8
  li a0, 64
  vsetvli t0, a0, e8, m1, ta, ma
  vmv.v.i v1, 0
  vmv.v.i v2, 0
  vmv.v.x v3, x0

accumulate:
  vle8.v v4, (a1)
  vsaddu.vv v1, v1, v4
  vsadd.vv v2, v2, v4
  vsrl.vi v5, v4, 2
  vssubu.vv v3, v5, v3
  csrr t1, vxsat
  sw t1, 0(a2)
  csrwi vxsat, 0
  addi a1, a1, 64
  addi a2, a2, 4
  addi a4, a4, -1
  bnez a4, accumulate

  // halfword accumulation of the first rows
  la a1, rows
  li a0, 32
  vsetvli t0, a0, e16, m1, ta, ma
  vmv.v.i v6, -1
  vle16.v v7, (a1)
  vsaddu.vv v6, v6, v7
  vssub.vx v8, v7, a0
  csrr t2, vcsr
  csrrwi t3, vcsr, 4
  csrr t4, vxrm

  la a3, sums
  vsetvli t0, x0, e8, m1, ta, ma
  vse8.v v1, (a3)
  addi a3, a3, 64
  vse8.v v2, (a3)
  CASE_END

  .data
rows: random_bytes 512, 5

  .bss
flags: .space 32
sums: .space 128
