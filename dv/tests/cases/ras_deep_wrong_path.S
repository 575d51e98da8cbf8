#include "test.h"

/* A random branch four calls deep. Whichever way it is mispredicted, the wrong path
   returns three times and then calls the long leaf, so it pops the three top entries
   of the return stack and pushes over the third. After the repair the correct path
   returns through all three. */
#define ITERATIONS 300
#define LFSR_SEED 0x2c9e51b7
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

  .p2align 5
level_c:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, level_d
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  /* One LFSR step decides the branch */
  .p2align 5
level_d:
  andi t0, s6, 1
  srli s6, s6, 1
  neg t1, t0
  and t1, t1, s7
  xor s6, s6, t1
  beqz t0, 1f
  addi s8, s8, 1
1:
  ret

  /* More windows than the FTQ holds, so the wrong path cannot leave the leaf before
     the redirect */
  .p2align 5
long_leaf:
  .rept 56
  addi s9, s9, 1
  j 1f
  .p2align 5
1:
  addi s9, s9, -1
  .endr
  addi s9, s9, 1
  ret
