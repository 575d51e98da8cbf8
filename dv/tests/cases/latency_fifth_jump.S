#include "test.h"

/* Six branches on random bits per pass, each taken to byte 16 of a target window,
   which holds a segment load and a jump back. Four branches at the head of each
   target window are taken in turn in a warm-up, so the BTB holds them and never
   the jump, which is the fifth branch of its window. Each target window is
   followed by seven of padding, and each branch by five windows of adds, so that
   the blocks predicted around a dispatch hold no other branch. */
#define PASSES 300
#define WARM_ROUNDS 8
#define PAD_ADDS 40
#define SEED 0x2545f4914f6cdd1d

  .bss
  .p2align 6
buffer:
  .skip 256

  .macro branch index
  .p2align 5
  srli t1, s0, \index
  andi t1, t1, 1
  bnez t1, taken_\index
back_\index:
  .option push
  .option norvc
  .rept PAD_ADDS
  addi a6, a6, 1
  .endr
  .option pop
  .endm

  /* The head branches run only in the warm-up, where exactly one of a2 to a5 is set */
  .macro target index
  .p2align 8
window_\index:
  .option push
  .option norvc
  bnez a2, warm_exit
  bnez a3, warm_exit
  bnez a4, warm_exit
  bnez a5, warm_exit
taken_\index:
  vlseg2e32.v v4, (a1)
  j back_\index
  .option pop
  .endm

  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 4, e32, m1, ta, ma
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li a6, 0
  li a7, 0

  /* BTB WARM-UP */
  /* The rounds also carry the training past the predictor's reset sweep */
  li s3, WARM_ROUNDS
warm:
  .irp index, 0, 1, 2, 3, 4, 5
  .irp head, a2, a3, a4, a5
  li \head, 1
  call window_\index
  li \head, 0
  .endr
  .endr
  addi s3, s3, -1
  bnez s3, warm

  /* RANDOM PASSES */
  li s0, SEED
  li s2, PASSES

  .p2align 5
pass:
  XORSHIFT s0, t1
  branch 0
  branch 1
  branch 2
  branch 3
  branch 4
  branch 5
  addi s2, s2, -1
  bnez s2, pass

  /* RESULTS */
  li t0, PASSES * 6 * PAD_ADDS
  bne a6, t0, fail
  li t0, WARM_ROUNDS * 6 * 4
  bne a7, t0, fail
  MAIN_RETURN

  target 0
  target 1
  target 2
  target 3
  target 4
  target 5

  /* An add ahead of the return, so that a dispatch here delivers a micro-op
     before the return, which the BTB misses in the reset sweep */
  .p2align 8
warm_exit:
  addi a7, a7, 1
  ret
