#include "test.h"

/* A loop of 48 windows, 64 bytes apart, each of seven adds and a jump to the next.
   Every block ends in a taken jump, so the rate of target 1 holds only when the
   micro-BTB predicts each of the 48 jumps with no bubble. */
#define LAPS 500

  MAIN_ENTRY
  li s0, LAPS
  li a3, 0
  j chain

  .p2align 6
chain:
  .option push
  .option norvc
  .rept 47
  .rept 7
  addi a3, a3, 1
  .endr
  j 1f
  .p2align 6
1:
  .endr

  /* last window, with the loop end */
  .rept 5
  addi a3, a3, 1
  .endr
  addi s0, s0, -1
  beqz s0, done
  j chain
  .option pop

done:
  li t0, LAPS * (47 * 7 + 5)
  bne a3, t0, fail
  MAIN_RETURN
