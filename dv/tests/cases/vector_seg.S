#include "test.h"

/* Segment and whole-register vector operations, all of them microcoded. LOOP_STORE
   adds a scalar store, which decode cracks, to every iteration. */
#define ITERATIONS 1500

  .bss
  .p2align 6
src:
  .skip 1024
dst:
  .skip 1024

  .text
  .globl main
main:
  la a1, src
  la a2, dst
  li t1, 32
  li t2, 256
1:
  sb t2, 0(a1)
  addi a1, a1, 1
  addi t2, t2, -1
  bnez t2, 1b
  la a1, src

  vsetivli t0, 4, e32, m1, ta, ma
  vid.v v2
  vsll.vi v2, v2, 3
  li a0, ITERATIONS
loop:
  vlseg4e32.v v4, (a1)
  vsseg4e32.v v4, (a2)
  vlsseg2e32.v v8, (a1), t1
  vssseg2e32.v v8, (a2), t1
  vluxseg2ei32.v v12, (a1), v2
  vsuxseg2ei32.v v12, (a2), v2
  vl2re32.v v16, (a1)
  vs2r.v v16, (a2)
  vmv4r.v v20, v16
  vmv8r.v v24, v16
  vl1re8.v v1, (a1)
  vs1r.v v1, (a2)
  vlseg8e32.v v16, (a1)
  add a3, a3, t0
#ifdef LOOP_STORE
  sd a3, 512(a2)
#endif
  addi a0, a0, -1
  bnez a0, loop

  li a0, 0
  ret
