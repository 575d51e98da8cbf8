#include "test.h"

/* Three calls down to a return that starts a window, behind three windows of 32-bit
   instructions. The testbench redirects at the end of each of those windows, and
   again a few cycles later, so that the second redirect meets the return in every
   prediction stage. */
#define PASSES 500

  .option norelax

  .macro FILL reg
  .option push
  .option norvc
  .rept 8
  addi \reg, \reg, 1
  .endr
  .option pop
  .endm

  .macro LEVEL callee
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, \callee
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
  .endm

  MAIN_ENTRY
  li s5, PASSES
  li s8, 0

  /* A short loop ahead of the calls, so that commits can stop well before the next
     redirect */
outer:
  li t5, 10
1:
  addi t5, t5, -1
  bnez t5, 1b
  jal ra, level_a
  addi s5, s5, -1
  bnez s5, outer

  li t0, PASSES * 8
  bne s8, t0, fail
  MAIN_RETURN

  .p2align 5
level_a:
  LEVEL level_b

  .p2align 5
level_b:
  LEVEL level_c

  .p2align 5
level_c:
  LEVEL level_d

  .p2align 5
level_d:
  FILL s8
  FILL t3
  FILL t4
  .option push
  .option norvc
  jalr zero, 0(ra)
  .option pop
