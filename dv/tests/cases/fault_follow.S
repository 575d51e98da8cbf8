#include "test.h"

/* A 32-byte window called on every round: an add, the illegal word 0xffffffff and six
   adds. The M handler steps over the illegal word and returns to the add behind it. */
#define ROUNDS 400

  MAIN_ENTRY
  la t0, m_handler
  csrw mtvec, t0
  li s1, ROUNDS
round:
  call window
  addi s1, s1, -1
  bnez s1, round
  MAIN_RETURN

  .option push
  .option norvc
  .p2align 5
window:
  addi a1, a1, 1
  .word 0xffffffff
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  addi a7, a7, 1
  ret

  .p2align 2
m_handler:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
  .option pop
