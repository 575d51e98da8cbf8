#include "test.h"

/* Chains of windows that hold one or two micro-ops each and jump to the next window,
   entered at a different halfword in every window */
#define PASSES 220

  .option norelax

  .macro W body:vararg
  .option push
  .option norvc
  \body
  .option pop
  .endm

  .macro PAD halfwords
  .p2align 5
  .rept \halfwords
  c.nop
  .endr
  .endm

  /* Two micro-ops, compressed or 32-bit */
  .macro TWO_UOPS pad
  PAD \pad
1:
  c.addi t0, 1
  c.j 1f
  .endm

  .macro TWO_WIDE pad
  PAD \pad
1:
  W addi t1, t1, 1
  W jal zero, 1f
  .endm

  .macro ONE_UOP pad
  PAD \pad
1:
  c.j 1f
  .endm

  .macro ONE_WIDE pad
  PAD \pad
1:
  W jal zero, 1f
  .endm

  .macro PASS_END label
  PAD 3
1:
  addi s1, s1, -1
  bnez s1, \label
  .endm

  MAIN_ENTRY
  li t0, 0
  li t1, 0

  /* Two micro-ops per window */
  li s1, PASSES
  j two_chain
  .p2align 5
two_chain:
  .irp pad, 0, 5, 14, 2, 9, 12, 1, 7, 13, 3, 10, 6, 0, 11, 4, 8, 14, 2, 9, 5
  TWO_UOPS \pad
  .endr
  .irp pad, 12, 1, 7, 0, 3, 10, 6, 12, 11, 4, 8, 2, 2, 9, 5, 0, 12, 7, 1, 10
  TWO_WIDE \pad
  .endr
  PASS_END two_chain

  /* One micro-op per window */
  li s1, PASSES
  j one_chain
  .p2align 5
one_chain:
  .irp pad, 0, 5, 15, 2, 9, 12, 1, 7, 13, 3, 10, 6, 0, 11, 4, 8, 14, 2, 9, 5
  ONE_UOP \pad
  .endr
  .irp pad, 13, 1, 7, 0, 3, 10, 6, 14, 11, 4, 8, 2, 2, 9, 5, 0, 12, 7, 1, 10
  ONE_WIDE \pad
  .endr
  PASS_END one_chain

  /* One and two in turn */
  li s1, PASSES
  j mixed_chain
  .p2align 5
mixed_chain:
  .irp pad, 0, 5, 14, 2, 9, 12, 1, 7, 13, 3, 10, 6, 0, 11, 4, 8, 14, 2, 9, 5
  ONE_UOP \pad
  TWO_UOPS \pad
  .endr
  PASS_END mixed_chain

  li t2, PASSES * 40
  bne t0, t2, fail
  MAIN_RETURN
