#include "test.h"

/* Windows with two conditional branches, the second one compressed and never
   taken. The first one alternates from pass to pass and skips an add, so that a
   block starting behind it learns the second branch, and a later block that
   passes the first one ends at the second and falls through. The instruction
   behind the second branch is a jump or an add, and one second branch sits at
   the last halfword of its window. Every add to a6 lies on the wrong path. */
#define PASSES 24
#define GROUPS 12

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  MAIN_ENTRY
  li a6, 0
  li a0, 0
  li s0, 1
  li s1, PASSES

pass:
  .rept GROUPS

  /* C.BEQZ, THEN A 32-BIT JUMP */
  .p2align 5
1:
  c.addi a1, 1
  andi t0, s1, 1
  beqz t0, 2f
  c.addi a2, 1
2:
  c.add a3, a2
  c.beqz s0, 3f
  .option push
  .option norvc
  jal x0, 1f
  .option pop
3:
  WRONG_PATH

  /* C.BNEZ, THEN AN ADD AND A JUMP */
  .p2align 5
1:
  c.addi a1, 1
  andi t0, s1, 1
  bnez t0, 2f
  c.addi a2, 3
2:
  c.bnez a0, 3f
  c.addi a2, 1
  c.add a3, a2
  c.j 1f
3:
  WRONG_PATH

  /* C.BEQZ AT BYTE 30, FALLING INTO THE NEXT WINDOW */
  .p2align 5
1:
  c.addi a1, 1
  andi t0, s1, 1
  beqz t0, 2f
  .option push
  .option norvc
  add a2, a2, a1
  add a3, a3, a2
2:
  add a4, a4, a3
  add a5, a5, a4
  .option pop
  c.add a2, a5
  c.add a3, a2
  c.beqz s0, 3f
  c.addi a4, 5
  c.add a5, a4
  c.j 1f
3:
  WRONG_PATH

  /* C.BNEZ, THEN A 32-BIT ADD */
  .p2align 5
1:
  c.addi a1, 1
  andi t0, s1, 2
  beqz t0, 2f
  c.addi a2, 1
2:
  c.bnez a0, 3f
  .option push
  .option norvc
  add a2, a2, a1
  .option pop
  c.add a3, a2
  c.j 1f
3:
  WRONG_PATH

  .p2align 5
1:
  .endr

  addi s1, s1, -1
  beqz s1, done
  j pass

done:
  bnez a6, fail
  MAIN_RETURN
