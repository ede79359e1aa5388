// Vector CSR reads and writes, vset forms and a vector instruction started at a nonzero vstart
#include "case.h"

CASE_BEGIN
  csrr s0, vlenb
  csrr s1, vtype
  csrr s2, vl

  // vxrm, vxsat and vcsr
  csrwi vxrm, 3
  csrr s3, vcsr
  csrsi vcsr, 1
  csrr s4, vxsat
  csrci vxsat, 1
  li t1, 0xfff
  csrrw s5, vcsr, t1
  csrrs s6, vxrm, x0
  csrrc s7, vcsr, t1
  csrrsi s8, vxrm, 2
  csrrci s9, vxrm, 3
  csrrwi s10, vxsat, 3

  // vset forms
  li a0, 100
  vsetvli s0, a0, e8, m1, tu, mu
  vsetvli s1, x0, e32, m4, ta, mu
  vsetvli x0, x0, e8, m1, tu, ma
  csrr s2, vl
  csrr s3, vtype
  vsetivli s4, 17, e16, m2, ta, ma
  li t2, 0xd1
  vsetvl s5, a0, t2
  csrr s6, vtype
  vsetivli s7, 0, e8, m1, tu, mu
  li t2, 0x18
  vsetvl s8, a0, t2
  csrr s9, vtype
  csrr s10, vl
  li t2, 0x100
  vsetvl s8, a0, t2
  csrr s9, vtype

  // prestart elements stay undisturbed
  li a0, 64
  vsetvli t0, a0, e8, m1, tu, mu
  la a1, data
  vle8.v v1, (a1)
  vmv.v.i v2, 7
  csrwi vstart, 5
  csrr s11, vstart
  vadd.vv v2, v1, v1
  csrr t3, vstart
  li t4, 40
  csrw vstart, t4
  vle8.v v3, (a1)
  li t4, 0x3ff
  csrw vstart, t4
  csrr t5, vstart
  vxor.vv v4, v1, v1
  csrr t6, vstart
  la a2, result
  vse8.v v2, (a2)
  CASE_END

  .data
data: random_bytes 64, 2024

  .bss
result: .space 64
