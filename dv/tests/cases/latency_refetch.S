#include "test.h"

/* Six branches on random bits per pass, each in a window of its own and taken to a
   window that starts with a segment load and jumps back. An sfence.vma at the top of
   every pass empties the micro-op cache, and the code stays in the instruction cache.
   NO_FENCE leaves the fence out, so the targets hit in the micro-op cache. */
#define PASSES 1200
#define SEED 0x9e3779b97f4a7c15

  .bss
  .p2align 6
buffer:
  .skip 256

  .macro branch index
  .p2align 5
  srli t1, s0, \index
  andi t1, t1, 1
  bnez t1, taken_\index
back_\index:
  .endm

  .macro target index
  .p2align 5
taken_\index:
  vlseg2e32.v v4, (a1)
  j back_\index
  .endm

  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 4, e32, m1, ta, ma
  li s0, SEED
  li s2, PASSES

  .p2align 5
pass:
#ifndef NO_FENCE
  sfence.vma
#endif
  XORSHIFT s0, t1
  branch 0
  branch 1
  branch 2
  branch 3
  branch 4
  branch 5
  addi s2, s2, -1
  bnez s2, pass
  MAIN_RETURN

  target 0
  target 1
  target 2
  target 3
  target 4
  target 5
