#include "test.h"

/* Microcoded instructions between branches on a xorshift value, so that branches
   mispredict while a patch commit waits for the routine in flight to end */
#define ITERATIONS 1800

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
  li a5, 0x2545f491
  li a6, 0
  li a7, 0
loop:
  vmv8r.v v8, v16
  XORSHIFT a5, t1
  andi t1, a5, 1
  beqz t1, 1f
  addi a6, a6, 1
1:
  vlseg8e32.v v16, (a1)
  andi t1, a5, 2
  bnez t1, 2f
  addi a7, a7, 1
2:
  vs8r.v v16, (a2)
  addi a0, a0, -1
  bnez a0, loop

  add a6, a6, a7
  beqz a6, fail
  li a0, 0
  ret
fail:
  li a0, 1
  j test_fail
