#include "test.h"

/* 32-bit instructions that start at byte 30 of a 32-byte window, in hot and cold code */
#define HOT_ITERATIONS 1500
#define TARGET_ITERATIONS 800

  .macro FILL count
  .rept \count
  c.addi a1, 1
  .endr
  .endm

  /* 32-bit forms even where a compressed one exists */
  .macro WIDE_ADD
  .option push
  .option norvc
  add a2, a2, a1
  .option pop
  .endm

  .macro WIDE_BNEZ label
  .option push
  .option norvc
  bnez a0, \label
  .option pop
  .endm

  .macro WIDE_CALL label
  .option push
  .option norvc
  jal ra, \label
  .option pop
  .endm

  MAIN_ENTRY

  /* Hot loop: every window ends in a straddler, the last one is the back edge */
  li a0, HOT_ITERATIONS
  .p2align 5
hot_loop:
  FILL 15
  WIDE_ADD
  FILL 14
  WIDE_CALL leaf
  FILL 14
  WIDE_ADD
  c.addi a0, -1
  FILL 13
  WIDE_BNEZ hot_loop

  /* Back edge whose target is a straddler at byte 30 */
  li a0, TARGET_ITERATIONS
  j target_entry
  .p2align 5
  FILL 15
target_entry:
  WIDE_ADD
  c.addi a0, -1
  FILL 13
  WIDE_BNEZ target_entry

  /* Cold code, run once, crossing a 64-byte line at every other window and a page */
  j cold_start
  .p2align 12
  .skip 3072
cold_start:
  FILL 15
  WIDE_ADD
  .rept 63
  FILL 14
  WIDE_ADD
  .endr

  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .p2align 5
leaf:
  FILL 6
  ret
