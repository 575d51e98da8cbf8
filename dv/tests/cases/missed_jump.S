#include "test.h"

/* Loops closed by jumps that the BTB does not hold, run long enough for their
   windows to stream from the micro-op cache. A c.j behind a 32-bit instruction at
   halfword 15 closes a loop, as in the start-up code, with 0 to 3 adds between the
   two. A c.j that is the fifth branch of its window is never kept. A compressed
   branch in the middle of a window is taken on every other lap and otherwise falls
   through to the rest of the window. Every add to a6 lies on the wrong path. */
#define LAPS 300
#define TAIL 12

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  /* The loop branch at byte 26 and the straddler at byte 30 of one window, the jump
     back in the next */
  .macro STRADDLE_LOOP gap
  li t0, 0
  li t1, LAPS
  j 1f
  .p2align 5
  .rept 13
  WRONG_PATH
  .endr
1:
  bgeu t0, t1, 2f
  .option push
  .option norvc
  addi a1, a1, 1
  .option pop
  .rept \gap
  c.addi a2, 1
  .endr
  c.addi t0, 1
  c.j 1b
2:
  .endm

  MAIN_ENTRY
  li a6, 0
  li a1, 0
  li a2, 0
  li a3, 0

  /* C.J BEHIND A STRADDLER */
  STRADDLE_LOOP 0
  STRADDLE_LOOP 1
  STRADDLE_LOOP 3

  /* C.J AS THE FIFTH BRANCH OF ITS WINDOW */
  li s0, LAPS
3:
  andi a4, s0, 1
  andi a5, s0, 2
  j 4f
  .p2align 5
4:
  c.bnez a4, 5f
  c.addi a3, 1
5:
  c.bnez a5, 6f
  c.addi a3, 1
6:
  c.beqz a4, 7f
  c.addi a3, 1
7:
  c.beqz a5, 8f
  c.addi a3, 1
8:
  c.j 9f
  .rept 7
  WRONG_PATH
  .endr
9:
  c.addi s0, -1
  c.bnez s0, 3b

  /* BRANCH IN MID-WINDOW, TAKEN ON EVEN LAPS */
  li s0, LAPS
10:
  andi a4, s0, 1
  j 11f
  .p2align 5
11:
  c.addi a3, 1
  c.beqz a4, 12f
  .rept TAIL
  c.addi a3, 1
  .endr
  c.j 12f
  .p2align 5
12:
  c.addi s0, -1
  c.bnez s0, 10b

  /* RESULTS */
  li t0, 3 * LAPS
  bne a1, t0, fail
  li t0, 4 * LAPS
  bne a2, t0, fail
  li t0, 2 * LAPS + LAPS + (LAPS / 2) * TAIL
  bne a3, t0, fail
  bnez a6, fail
  MAIN_RETURN
