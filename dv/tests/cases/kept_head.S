#include "test.h"

/* A chain of cold windows whose jumps, calls and returns the predictors do not
   know yet, so each one is found by pre-decode. The instructions in front of each
   one vary in count, length, fusion, cracking and microcode, around the limit of
   one decode group. Some calls go to a window that the micro-op cache already
   holds. Every add to a6 lies on the wrong path. */
#define PASSES 3
#define GROUPS 40
#define WARM_CALLS 8

  .macro FILL count
  .rept \count
  c.addi a1, 1
  .endr
  .endm

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  MAIN_ENTRY
  vsetvli t0, zero, e64, m1, ta, ma
  li a6, 0
  li s1, PASSES

  /* HOT WINDOW INTO THE MICRO-OP CACHE */
  li t6, WARM_CALLS
warm:
  jal ra, hot
  addi t6, t6, -1
  bnez t6, warm

pass:
  .rept GROUPS

  /* FUSED PAIR IN FRONT */
  .p2align 5
  .option push
  .option norvc
  lui a4, 0x12
  addi a4, a4, 0x345
  .option pop
  c.addi a1, 1
  .option push
  .option norvc
  jal x0, 1f
  .option pop
  WRONG_PATH

  /* MICROCODED MOVE IN FRONT */
  .p2align 5
1:
  vmv2r.v v2, v4
  c.addi a1, 1
  c.j 1f
  WRONG_PATH

  /* CALL, THEN A RETURN BEHIND TWO ADDS */
  .p2align 5
1:
  c.addi a3, 1
  .option push
  .option norvc
  jal ra, 2f
  .option pop
  c.addi a1, 1
  c.j 1f
  WRONG_PATH
  .p2align 5
2:
  c.addi a1, 2
  c.add a5, a1
  c.jr ra
  WRONG_PATH

  /* 32-BIT ADD AT BYTE 30, JUMP IN THE NEXT WINDOW */
  .p2align 5
1:
  FILL 15
  .option push
  .option norvc
  add a2, a2, a1
  .option pop
  c.addi a1, 1
  c.j 1f
  WRONG_PATH

  /* FIVE IN FRONT, SIX WITH THE JUMP */
  .p2align 5
1:
  FILL 5
  c.j 1f
  WRONG_PATH

  /* SIX IN FRONT, ONE TOO MANY */
  .p2align 5
1:
  FILL 6
  c.j 1f
  WRONG_PATH

  /* STORES AND A CALL, SIX INSTRUCTIONS IN ELEVEN MICRO-OPS */
  .p2align 5
1:
  sd a1, -8(sp)
  sd a2, -16(sp)
  sd a3, -24(sp)
  sd a5, -32(sp)
  c.addi a1, 1
  .option push
  .option norvc
  jal ra, 2f
  .option pop
  c.j 1f
  WRONG_PATH
  .p2align 5
2:
  c.addi a1, 3
  c.jr ra
  WRONG_PATH

  /* NEVER-TAKEN BRANCH IN FRONT */
  .p2align 5
1:
  .option push
  .option norvc
  beq a1, x0, 3f
  .option pop
  c.addi a1, 1
  c.j 1f
3:
  WRONG_PATH

  /* COLD CALLS INTO THE HOT WINDOW */
  .p2align 5
1:
  c.addi a3, 1
  .option push
  .option norvc
  jal ra, hot
  .option pop
  c.addi a1, 1
  .option push
  .option norvc
  lui a4, 0x23
  addi a4, a4, 0x456
  jal ra, hot
  .option pop
  c.j 1f
  WRONG_PATH

  /* JUMP AT BYTE 30 */
  .p2align 5
1:
  FILL 15
  .option push
  .option norvc
  jal x0, 1f
  .option pop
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

  .p2align 5
hot:
  c.addi a1, 1
  c.addi a1, 1
  c.jr ra
