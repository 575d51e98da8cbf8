#include "test.h"

/* A long loop of microcoded instructions, so that a patch commit from the testbench
   lands while one of these routines is being delivered */
#define ITERATIONS 3000

  .bss
  .p2align 6
buffer:
  .skip 2048

  .text
  .globl main
main:
  la a1, buffer
  addi a2, a1, 1024
  vsetivli t0, 4, e32, m1, ta, ma
  li a0, ITERATIONS
loop:
  vmv8r.v v8, v16
  vlseg8e32.v v16, (a1)
  vmv2r.v v2, v4
  add a3, a3, a0
  vs8r.v v16, (a2)
  vl4re32.v v4, (a1)
  xor a4, a4, a3
  addi a0, a0, -1
  bnez a0, loop

  li a0, 0
  ret
