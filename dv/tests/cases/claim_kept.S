#include "test.h"

/* Calls from cold code into two hot windows that each hold a microcoded instruction
   and return. The hot windows stream from the micro-op cache, and the return lands at
   the start of a cold window whose first decode group ends in a jump the predictors
   have not seen, behind 0 to 4 adds, so pre-decode redirects with the head kept while
   the routine of the hot window may still be writing. Every add to a6 lies on the
   wrong path. */
#define GROUPS 256
#define PASSES 2

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  .bss
  .p2align 6
buffer:
  .skip 256

  .text
  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 4, e32, m1, ta, ma
  li a6, 0
  li s1, PASSES

  /* WARM THE HOT WINDOWS */
  li t6, 8
warm:
  jal ra, hot_segment
  jal ra, hot_move
  addi t6, t6, -1
  bnez t6, warm

pass:
  .set index, 0
  .rept GROUPS

  /* CALL AT BYTE 28, RETURN TO THE NEXT WINDOW */
  .p2align 5
1:
  .option push
  .option norvc
  .rept 7
  addi a1, a1, 0
  .endr
  .if (index & 1)
  jal ra, hot_move
  .else
  jal ra, hot_segment
  .endif
  .option pop

  /* MISSED JUMP BEHIND 0 TO 4 ADDS */
  .rept (index % 5)
  c.addi a2, 1
  .endr
  c.j 1f
  WRONG_PATH
  .set index, index + 1
  .endr

  .p2align 5
1:
  addi s1, s1, -1
  beqz s1, done
  j pass

done:
  bnez a6, fail
  MAIN_RETURN

  /* HOT WINDOWS */
  .p2align 5
hot_segment:
  c.addi a3, 1
  vlseg8e32.v v16, (a1)
  c.addi a3, 1
  c.addi a3, 1
  c.jr ra
  WRONG_PATH

  .p2align 5
hot_move:
  c.addi a3, 1
  vmv2r.v v2, v4
  c.addi a3, 1
  c.jr ra
  WRONG_PATH
