#include "case.h"

/* I/O window traffic. The device's counter advances on every read and its FIFO pops, so
   a read performed twice or lost changes every later value. RAM loads and stores are
   interleaved with the device accesses, and stores to the device must wait for none of
   them. */

#define IO_DEVICE 0x02100000
#define IO_COUNTER 0x0
#define IO_FIFO 0x4
#define IO_LOG 0x8
#define IO_SCRATCH 0x10

CASE_BEGIN
  li s0, IO_DEVICE
  la s1, buffer
  li s2, 24
  li s11, 0

1:
  lw t0, IO_COUNTER(s0)
  sw t0, 0(s1)
  lw t1, IO_FIFO(s0)
  add t2, t0, t1
  sw t2, IO_LOG(s0)
  lw t3, 0(s1)
  sw t3, IO_SCRATCH(s0)
  lw t4, IO_SCRATCH(s0)
  fold t0
  fold t1
  fold t4
  sw t1, 4(s1)
  addi s1, s1, 8
  addi s2, s2, -1
  bnez s2, 1b

  lw t0, IO_LOG(s0)
  fold t0
  la t1, checksum
  sw s11, 0(t1)
  CASE_END

  .data
buffer:
  .space 24 * 8
checksum:
  .word 0
