#include "test.h"

/* Two hot functions in one window: f covers bytes 0 to 9 and g starts at byte 16. A
   loop calls both, so after warm-up both should stream from the micro-op cache. */
#define ITERATIONS 2500

  MAIN_ENTRY
  li s1, ITERATIONS
  li a1, 0
  li a2, 0

hot:
  call f
  call g
  addi s1, s1, -1
  bnez s1, hot

  li t0, ITERATIONS * 3
  bne a1, t0, fail
  li t0, ITERATIONS * 5
  bne a2, t0, fail
  MAIN_RETURN

  .p2align 5
f:
  .option push
  .option norvc
  addi a1, a1, 1
  .option pop
  c.addi a1, 1
  c.addi a1, 1
  ret
  .p2align 4
g:
  c.addi a2, 2
  c.addi a2, 3
  ret
