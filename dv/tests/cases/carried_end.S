#include "test.h"

/* A loop over three 32-byte windows. Each window holds a conditional branch in its first
   half, taken forward inside the window on every third pass, and the last instruction
   of the second window straddles into the third. A jump in the second window adds a
   block to every pass, so that 15 blocks every three passes move the FTQ index of each
   block from one period to the next. */
#define PASSES 4000

  MAIN_ENTRY
  li s0, 1
  li s1, PASSES
  j loop

  .p2align 5
loop:
  .option push
  .option norvc
  addi a1, a1, 1
  beqz s0, 1f
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi t1, t1, 1
1:
  addi a6, a6, 1
  addi a7, a7, 1

  addi t3, t3, 1
  beqz s0, 2f
  addi a2, a2, 1
  addi a3, a3, 1
  .option pop
  c.j 2f
  c.addi a4, 1
  .option push
  .option norvc
2:
  addi t1, t1, 1
  addi t2, t2, 1
  .option pop
  c.addi t4, 1
  .option push
  .option norvc
  addi t5, t5, 1
  .option pop

  c.beqz s0, 3f
  c.addi a2, 1
  c.addi a3, 1
3:
  c.addi s0, 1
  .option push
  .option norvc
  addi a5, s0, -3
  snez a5, a5
  neg a5, a5
  .option pop
  c.and s0, a5
  c.addi s1, -1
  c.bnez s1, loop

  MAIN_RETURN
