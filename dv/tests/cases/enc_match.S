#include "test.h"

/* A hot loop of ordinary instructions for the encoding-match tests. The testbench
   matches one of them once the loop is held in the micro-op cache:
     xori a5, a5, 0x5a5   value 0x5a57c793, mask 0xffffffff
     slli a4, a4, 5       value 0x00571713, mask 0xffffffff (issued as c.slli a4, 5) */
#define ITERATIONS 6000

  .text
  .globl main
main:
  li a0, ITERATIONS
  li a4, 1
  li a5, 3
  .p2align 5
loop:
  add a1, a1, a0
  .option push
  .option norvc
  xori a5, a5, 0x5a5
  .option pop
  c.slli a4, 5
  srli a4, a4, 5
  add a2, a2, a5
  xor a3, a3, a1
  sub a6, a2, a3
  or a7, a6, a4
  addi a0, a0, -1
  bnez a0, loop

  li a0, 0
  ret
