#include "test.h"

/* Cold straight-line code larger than the micro-op cache, full of branches on a random
   bit, so that mispredict redirects keep meeting micro-op cache fills */
#define PASSES 12
#define LFSR_TAPS 0x80200003

  .macro STEP
  srli t1, s0, 1
  andi t2, s0, 1
  neg t2, t2
  and t2, t2, s1
  xor s0, t1, t2
  andi t3, s0, 1
  beqz t3, 1f
  c.addi a1, 1
  add a2, a2, a1
  xor a3, a3, a2
1:
  slli a4, a2, 3
  add a5, a5, a4
  .endm

  .text
  .globl main
main:
  li s0, 0x1d872b41
  li s1, LFSR_TAPS
  li a0, PASSES
pass:
  .rept 256
  STEP
  .endr
  addi a0, a0, -1
  beqz a0, done
  j pass
done:
  li a0, 0
  ret
