#include "test.h"

/* A conditional branch at byte 12 of a window that is entered right after a mispredict,
   so the FTQ is empty when its block is predicted. The branch is always taken for the
   first phase, which trains the micro-BTB, then follows a three-taken, one-not-taken
   pattern that only P2 can learn. On the not-taken iterations P2 overrides the micro-BTB
   after the fetch side has taken the block, and bytes 16 to 31 must still be delivered. */
#define STEADY 400
#define PATTERN 1200
#define LFSR_TAPS 0x80200003

  .text
  .globl main
main:
  li s1, STEADY + PATTERN
  li s2, 0x1d872b41
  li s3, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li s5, LFSR_TAPS

loop:
  /* random bit, so the branch below mispredicts about half the time */
  srli t0, s2, 1
  andi t1, s2, 1
  neg t1, t1
  and t1, t1, s5
  xor s2, t0, t1
  andi t1, s2, 1

  /* t2 = 1 while steady, then 1 on three of four iterations */
  li t2, 1
  li t0, PATTERN
  bgt s1, t0, 1f
  andi t3, s1, 3
  snez t2, t3
1:
  .option push
  .option norvc
  beqz t1, window
  addi a3, a3, 1
  j window

  .p2align 5
window:
  addi a1, a1, 1
  addi a2, a2, 3
  addi a3, a3, 5
  bnez t2, taken
  addi a1, a1, 7
  addi a2, a2, 11
  addi a3, a3, 13
  addi a1, a1, 17
  .option pop
taken:
  addi s1, s1, -1
  bnez s1, loop

  /* a1 and a2 each took their not-taken adds PATTERN / 4 times */
  li t0, (STEADY + PATTERN) + (PATTERN / 4) * 24
  bne a1, t0, fail
  li t0, 3 * (STEADY + PATTERN) + (PATTERN / 4) * 11
  bne a2, t0, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
