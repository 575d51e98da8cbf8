#include "test.h"

/* Jumps that the BTB never holds, next to younger blocks that P2 overrides, behind
   bursts of indirect jumps and conditional branches that fill the training buffers.
   Every pass runs a c.j as the fifth branch of its window, a c.j behind a straddler, a
   return behind a straddler, a short loop whose trip count changes every lap, and a
   run of indirect calls through a table. Every eighth lap starts with fence.i, so the
   windows go through pre-decode again. Every add to a6 lies on the wrong path. */
#define LAPS 400

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  .macro WIDE_ADD reg
  .option push
  .option norvc
  addi \reg, \reg, 1
  .option pop
  .endm

  .section .rodata
  .p2align 3
targets:
  .dword leaf0, leaf1, leaf2, leaf3, leaf1, leaf0, leaf3, leaf2

  .text
  MAIN_ENTRY
  li a6, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li s0, LAPS
  la s2, targets

lap:
  andi t0, s0, 7
  bnez t0, 1f
  fence.i
1:
  andi s1, s0, 1
  andi a5, s0, 2
  j fifth
  .p2align 5

  /* C.J AS THE FIFTH BRANCH */
fifth:
  c.bnez s1, 2f
  c.addi a3, 1
2:
  c.bnez a5, 3f
  c.addi a3, 1
3:
  c.beqz s1, 4f
  c.addi a3, 1
4:
  c.beqz a5, 5f
  c.addi a3, 1
5:
  c.j 6f
  .rept 5
  WRONG_PATH
  .endr
6:
  j straddle
  .p2align 5
  .rept 14
  WRONG_PATH
  .endr

  /* C.J BEHIND A STRADDLER, THEN A CALL TO A RETURN BEHIND ONE */
straddle:
  c.addi a1, 1
  WIDE_ADD a2
  c.j 7f
  .rept 3
  WRONG_PATH
  .endr
7:
  call ret_after_straddler

  /* LOOP WITH A TRIP COUNT OF 2 OR 3 */
  andi t4, s0, 1
  addi t4, t4, 2
  .p2align 5
8:
  c.addi a4, 1
  addi t4, t4, -1
  bnez t4, 8b

  /* INDIRECT CALLS AND BRANCHES CLOSE TOGETHER */
  li s3, 4
9:
  add t5, s0, s3
  andi t5, t5, 7
  slli t5, t5, 3
  add t5, t5, s2
  ld t5, 0(t5)
  jalr ra, t5
  andi t6, s3, 1
  beqz t6, 10f
  addi t1, t1, 1
10:
  addi s3, s3, -1
  bnez s3, 9b

  addi s0, s0, -1
  bnez s0, lap

  /* RESULTS */
  li t0, 2 * LAPS
  bne a3, t0, fail
  li t0, LAPS
  bne a1, t0, fail
  li t0, 2 * LAPS
  bne a2, t0, fail
  li t0, 5 * LAPS / 2
  bne a4, t0, fail
  bnez a6, fail
  MAIN_RETURN

  /* The ret starts two bytes into the window after the straddler */
  .p2align 5
  .rept 15
  c.nop
  .endr
ret_after_straddler:
  WIDE_ADD a2
  ret

  .p2align 5
leaf0:
  addi a0, a0, 1
  ret

  .p2align 5
leaf1:
  addi a0, a0, 2
  ret

  .p2align 5
leaf2:
  addi a0, a0, 3
  ret

  .p2align 5
leaf3:
  c.addi a0, 4
  c.jr ra
