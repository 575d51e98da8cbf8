#include "test.h"

/* 600 instructions with no control transfer, on 75 windows of 32 bytes, more
   blocks than the FTQ holds. */
#define LENGTH 600

  MAIN_ENTRY
  li a1, 0
  .p2align 6
  .option push
  .option norvc
  .rept LENGTH
  addi a1, a1, 1
  .endr
  .option pop
  li t0, LENGTH
  bne a1, t0, fail
  MAIN_RETURN
