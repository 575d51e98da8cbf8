#include "test.h"

/* Six conditional branches in one loop, each falling through once in a fixed
   period of 2 to 5 passes, behind a counter of its own. The tagged tables learn
   every one of them from the global history. */
#define ITERATIONS 4000

  .macro PERIODIC counter, period
  addi \counter, \counter, -1
  bnez \counter, 1f
  li \counter, \period
  addi a1, a1, 1
1:
  .endm

  MAIN_ENTRY
  li s0, ITERATIONS
  li t0, 2
  li t1, 3
  li t2, 4
  li t3, 5
  li t4, 3
  li t5, 4
  li a1, 0
  .p2align 5
loop:
  PERIODIC t0, 2
  PERIODIC t1, 3
  PERIODIC t2, 4
  PERIODIC t3, 5
  PERIODIC t4, 3
  PERIODIC t5, 4
  addi s0, s0, -1
  bnez s0, loop
  li t6, ITERATIONS / 2 + 2 * (ITERATIONS / 3) + 2 * (ITERATIONS / 4) + ITERATIONS / 5
  bne a1, t6, fail
  MAIN_RETURN
