#include "test.h"

/* A loop of 48 KiB of straight-line code, three quarters of the instruction cache and
   three lines in every set, far past the micro-op cache. After the first lap every
   fetch should hit the instruction cache, and decode runs full groups. */
#define LAPS 3

  MAIN_ENTRY
  li s0, LAPS
  li a3, 0
  j body

  .p2align 12
body:
  .option push
  .option norvc
  .rept 1535
  .rept 8
  addi a3, a3, 1
  .endr
  .endr

  /* last window, with the loop end */
  .rept 5
  addi a3, a3, 1
  .endr
  addi s0, s0, -1
  beqz s0, done
  j body
  .option pop

done:
  li t0, LAPS * (1535 * 8 + 5)
  bne a3, t0, fail
  MAIN_RETURN
