#include "test.h"

/* Calls on random bits to 200 functions, each in a window of its own. A function
   starts with a bne that is always taken, over 2 to 6 adds of both lengths, to its
   return. The functions sit at FUNCTION_BASE, where the testbench forces a
   mispredict on every conditional branch. An sfence.vma before every call empties
   the micro-op cache, and the code stays in the instruction cache. NO_FENCE leaves
   the fence out, so the returns hit in the micro-op cache. */
#define FUNCTIONS 200
#define CALLS 600
#define SEED 0x2545f4914f6cdd1d
#define FUNCTION_BASE 0x80002000

  MAIN_ENTRY
  li s4, 1
  li a0, 1
  li a3, 0

  /* The forced range of the test is fixed, so the placement is checked */
  la s1, functions
  li t0, FUNCTION_BASE
  bne s1, t0, fail

  li s0, SEED
  li s2, CALLS
  li s3, FUNCTIONS

  .p2align 5
1:
#ifndef NO_FENCE
  sfence.vma
#endif
  XORSHIFT s0, t1
  srli t1, s0, 24
  remu t1, t1, s3
  slli t1, t1, 5
  add t0, s1, t1
  jalr ra, 0(t0)
  addi s2, s2, -1
  bnez s2, 1b
  MAIN_RETURN

  /* FUNCTIONS */
  /* Count and lengths of the adds from an LCG on the index. The longest body (six
     32-bit adds) fills the window to its last halfword. */
  .p2align 12
functions:
  .set state, 0x1234567
  .rept FUNCTIONS
  .p2align 5
  .set state, (state * 1103515245 + 12345) & 0x7fffffff
  .set adds, 2 + ((state >> 16) % 5)
  .set lengths, state >> 4
  .option push
  .option norvc
  bne s4, zero, 2f
  .option pop
  .rept adds
  .if lengths & 1
  .option push
  .option norvc
  add a3, a3, a0
  .option pop
  .else
  c.addi a3, 1
  .endif
  .set lengths, lengths >> 1
  .endr
2:
  .option push
  .option norvc
  jalr zero, 0(ra)
  .option pop
  .endr
