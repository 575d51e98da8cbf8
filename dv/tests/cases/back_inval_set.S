#include "test.h"

/* Five loops sit 16 KiB apart, so their lines fall in one set of the 4-way instruction
   cache. Each loop runs long enough to be served from the micro-op cache, and the fifth
   line evicts a line whose micro-ops are still held. */
#define ROUNDS 40
#define INNER 16
#define BLOCKS 5

#define BLOCK(n, next) \
  .balign 16384; \
block##n: \
  li a0, INNER; \
1: \
  addi a1, a1, 1; \
  xor a2, a2, a1; \
  addi a0, a0, -1; \
  bnez a0, 1b; \
  j next

  MAIN_ENTRY
  li s1, ROUNDS
  li a1, 0
  li a2, 0
  j block0

round_end:
  addi s1, s1, -1
  bnez s1, block0

  li t0, ROUNDS * BLOCKS * INNER
  bne a1, t0, fail
  MAIN_RETURN

  BLOCK(0, block1)
  BLOCK(1, block2)
  BLOCK(2, block3)
  BLOCK(3, block4)
  BLOCK(4, round_end)
