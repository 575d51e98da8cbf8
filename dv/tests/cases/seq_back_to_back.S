#include "test.h"

/* Microcoded instructions back to back, with routines of 1 to 9 micro-ops in an order
   that leaves every carry of a sequencer group, a fence among them and a serializing
   CSR write every eighth pass */
#define ITERATIONS 700

  .bss
  .p2align 6
src:
  .skip 1024
dst:
  .skip 1024

  .text
  MAIN_ENTRY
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
  vid.v v30
  vsll.vi v30, v30, 3
  li t6, 0
  li a0, ITERATIONS
loop:
  vlseg2e32.v v4, (a1)
  vmv1r.v v1, v3
  vlseg3e32.v v4, (a1)
  vsseg4e32.v v4, (a2)
  vmv2r.v v2, v6
  vlsseg3e32.v v8, (a1), t1
  vl8re32.v v8, (a1)
  vmv8r.v v16, v8
  vs2r.v v2, (a2)
  vlseg5e32.v v16, (a1)
  vluxseg2ei32.v v12, (a1), v30
  fence
  vl4re32.v v4, (a1)
  vssseg7e32.v v16, (a2), t1
  vmv4r.v v4, v8
  vs1r.v v1, (a2)
  vlseg8e32.v v16, (a1)
  vsuxseg3ei32.v v12, (a2), v30
  vl1re8.v v1, (a1)
  add a3, a3, t0
  andi t5, a0, 7
  bnez t5, 2f
  csrs mstatus, t6
2:
  addi a0, a0, -1
  .option push
  .option norvc
  bnez a0, loop
  .option pop

  MAIN_RETURN
