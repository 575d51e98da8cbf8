#include "test.h"

/* An inner loop of fixed trip count, longer than the 256-bit global history, so that
   only the loop predictor can foresee its exit */
#define OUTER 40
#define TRIP 300

  .text
  .globl main
main:
  li s0, OUTER
  li a1, 0
outer:
  li t0, TRIP
  .p2align 5
inner:
  addi a1, a1, 3
  addi t0, t0, -1
  bnez t0, inner
  addi s0, s0, -1
  bnez s0, outer
  li t0, OUTER * TRIP * 3
  bne a1, t0, 1f
  li a0, 0
  ret
1:
  li a0, 1
  j test_fail
