#include "test.h"

/* Two branches that repeat a pattern of period 5 in a counted loop. A bimodal
   counter misses one in five of the first and two in five of the second, while the
   tagged tables learn both from the global history. */
#define ITERATIONS 6000
#define PERIOD 5
#define PATTERN 0x1a  /* bit n is the outcome of the second branch at phase n */

  .text
  .globl main
main:
  li s0, ITERATIONS
  li t2, PERIOD
  li t3, PATTERN
  li a1, 0
  .p2align 5
loop:
  addi t2, t2, -1
  bnez t2, 1f
  li t2, PERIOD
1:
  srl t4, t3, t2
  andi t4, t4, 1
  beqz t4, 2f
  addi a1, a1, 1
2:
  addi s0, s0, -1
  bnez s0, loop
  li t0, ITERATIONS / PERIOD * 3
  bne a1, t0, 3f
  li a0, 0
  ret
3:
  li a0, 1
  j test_fail
