#include "test.h"

/* A chain of jumps through 32 windows, each at the start of its own 128-byte block, so
   that every window needs its own line and the next-line prefetch of each a line of
   its own. The fence.i at each round's end empties the instruction cache while the
   BTB keeps the jumps, so the next round runs ahead into a burst of misses. */
#define ROUNDS 12

  MAIN_ENTRY
  li s0, ROUNDS
  li a3, 0

round:
  j chain

  .p2align 7
chain:
  .rept 32
  addi a3, a3, 1
  j 1f
  .p2align 7
1:
  .endr

  addi s0, s0, -1
  fence.i
  bnez s0, round

  li t0, ROUNDS * 32
  bne a3, t0, fail
  MAIN_RETURN
