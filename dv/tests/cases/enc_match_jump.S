#include "test.h"

/* A hot loop with a direct jump and a conditional branch that is always taken, each
   skipping two adds. The encoding-match tests divert one of them to a one-word routine,
   which replaces the transfer, so the adds behind it run from then on:
     j 1f                 value 0x00c0006f, mask 0xffffffff
     bgez a0, 2f          value 0x00055663, mask 0xffffffff
   The adds write registers that no branch reads. */
#define ITERATIONS 3000

  .text
  .globl main
main:
  li a0, ITERATIONS
  .p2align 5
  .option push
  .option norvc
loop:
  add a1, a1, a0
  j 1f
  addi t1, t1, 1
  addi t2, t2, 1
1:
  bgez a0, 2f
  addi t3, t3, 1
  addi t4, t4, 1
2:
  xor a3, a3, a1
  addi a0, a0, -1
  bnez a0, loop
  .option pop

  li a0, 0
  ret
