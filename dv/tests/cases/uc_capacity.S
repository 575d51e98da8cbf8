#include "test.h"

/* A loop of 192 windows that fills 7 of the 8 ways of every micro-op cache set. The
   first 128 windows hold 24 micro-ops each (eight cracked c.sd and eight c.addi), so
   each needs a group of 3 ways, and the last 64 hold eight 32-bit adds in one way. */
#define LAPS 60

  MAIN_ENTRY
  la s1, scratch
  li s0, LAPS
  li a0, 0
  li a2, 0
  li a3, 0
  j body

  .p2align 11
body:
  /* three-way windows */
  .rept 128
  c.sd a0, 0(s1)
  c.sd a0, 8(s1)
  c.sd a0, 16(s1)
  c.sd a0, 24(s1)
  c.sd a0, 32(s1)
  c.sd a0, 40(s1)
  c.sd a0, 48(s1)
  c.sd a0, 56(s1)
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a0, 1
  .endr

  /* one-way windows */
  .option push
  .option norvc
  .rept 63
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
  li t0, LAPS * (128 * 8 + 63 * 8 + 5)
  add t1, a2, a3
  add t1, t1, a0
  bne t1, t0, fail
  MAIN_RETURN

  .bss
  .p2align 6
scratch:
  .skip 64
