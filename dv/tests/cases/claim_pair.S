#include "test.h"

/* Two microcoded instructions in one window, a four-copy move and then a segment
   load, with the next window holding a jump that the BTB never keeps. A branch on a
   random bit enters one of two such pairs, so its mispredicts land in a pair's first
   window. In the first pair the jump is a c.j behind a straddler at halfword 15, in
   the second it is the fifth branch of its window. Every add to a6 lies on the wrong
   path. */
#define PASSES 500
#define SEED 0x2545f4914f6cdd1d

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
  li s0, SEED
  li s2, PASSES
  li a5, 0
  li a0, 0

  /* RANDOM BITS, BRANCH AT THE WINDOW END */
  .p2align 5
pass:
  XORSHIFT s0, t1
  andi a4, s0, 1
  .option push
  .option norvc
  bnez a4, pair_straddle
  .option pop

  /* SECOND PAIR: FIFTH BRANCH OF ITS WINDOW */
  .p2align 5
  c.addi a2, 1
  c.addi a2, 1
  vmv1r.v v1, v2
  vlseg2e32.v v12, (a1)
  c.addi a3, 1
  .rept 9
  c.addi a2, 1
  .endr
  c.bnez a0, 1f
  c.addi a3, 1
1:
  c.bnez a5, 2f
  c.addi a3, 1
2:
  c.beqz a0, 3f
  c.addi a3, 1
3:
  c.beqz a5, 4f
  c.addi a3, 1
4:
  c.j next
  .rept 7
  WRONG_PATH
  .endr

  /* FIRST PAIR: C.J BEHIND A STRADDLER */
  .p2align 5
pair_straddle:
  c.addi a2, 1
  c.addi a2, 1
  vmv4r.v v4, v8
  vlseg2e32.v v12, (a1)
  c.addi a3, 1
  .rept 8
  c.addi a2, 1
  .endr
  .option push
  .option norvc
  addi a3, a3, 1
  .option pop
  c.j next
  .rept 7
  WRONG_PATH
  .endr

  .p2align 5
next:
  andi a5, s0, 2
  andi a0, s0, 4
  addi s2, s2, -1
  bnez s2, pass

  bnez a6, fail
  MAIN_RETURN
