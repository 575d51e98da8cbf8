#include "test.h"

/* A random branch three calls deep. Whichever way it is mispredicted, the wrong path
   returns twice and calls, so it pops the two top entries of the return stack and
   pushes over the second one. After the repair the correct path returns through both. */
#define ITERATIONS 600
#define LFSR_SEED 0x1d872b41
#define LFSR_TAPS 0x80200003

  .option norelax

  MAIN_ENTRY
  li s5, ITERATIONS
  li s6, LFSR_SEED
  li s7, LFSR_TAPS
  li s8, 0
  li s9, 0

outer:
  jal ra, level_a
  addi s5, s5, -1
  bnez s5, outer

  li t0, ITERATIONS
  bne s9, t0, fail
  MAIN_RETURN

  /* Call, then call the long leaf from the return point */
  .p2align 5
level_a:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, level_b
  jal ra, long_leaf
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .p2align 5
level_b:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, level_c
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  /* One LFSR step decides the branch */
  .p2align 5
level_c:
  andi t0, s6, 1
  srli s6, s6, 1
  neg t1, t0
  and t1, t1, s7
  xor s6, s6, t1
  beqz t0, 1f
  addi s8, s8, 1
1:
  ret

  /* Long enough that the wrong path is still inside it when the redirect arrives */
  .p2align 5
long_leaf:
  .rept 24
  addi s9, s9, 1
  j 1f
  .p2align 5
1:
  addi s9, s9, -1
  .endr
  addi s9, s9, 1
  ret
