#include "test.h"

/* Fills of one window that meet each other. Each round starts with fence.i, so the
   micro-op cache is empty, then runs a loop that fits in one window, so later iterations
   look the window up before the first fill is written. Then a routine is entered at
   byte 12 of its window and right after at byte 0. Odd rounds skip the fence.i, so the
   same entries also run over a warm cache. */
#define ROUNDS 150
#define INNER 12

  MAIN_ENTRY
  li s1, ROUNDS
  li a1, 0
  li a3, 0
  la s2, two_entry
  addi s3, s2, 12

round:
  andi t0, s1, 1
  bnez t0, 1f
  fence.i
1:
  li a0, INNER
  j tiny

  .p2align 5
tiny:
  c.addi a1, 1
  c.addi a0, -1
  c.bnez a0, tiny

  jalr ra, 0(s3)
  jalr ra, 0(s2)
  addi s1, s1, -1
  bnez s1, round

  li t0, ROUNDS * INNER
  bne a1, t0, fail
  li t0, ROUNDS * (2 * 6 + 6)
  bne a3, t0, fail
  MAIN_RETURN

  /* byte 0 entry runs twelve adds, byte 12 entry six */
  .p2align 5
two_entry:
  .rept 6
  c.addi a3, 1
  .endr
  .rept 6
  c.addi a3, 1
  .endr
  ret
