#include "test.h"

/* Straight-line integer code in a counted loop, a mix of 16- and 32-bit forms */
#define ITERATIONS 1800

  .macro MIX_GROUP
  add   a1, a1, a2
  xor   a3, a3, a1
  c.addi a4, 3
  slli  a5, a4, 3
  c.add a2, a5
  srli  a6, a3, 7
  or    a7, a6, a2
  c.mv  t3, a7
  sub   t4, t3, a1
  andi  t5, t4, 0x3ff
  c.xor a3, a4
  addw  t6, t5, a3
  sltu  s2, t6, a1
  c.slli s3, 2
  add   s3, s3, s2
  xori  s4, s3, 0x55
  .endm

  .text
  .globl main
main:
  li a0, ITERATIONS
  li a1, 1
  li a2, 2
  li a3, 3
  li a4, 4
  li s3, 5
  .p2align 5
1:
  .rept 6
  MIX_GROUP
  .endr
  addi a0, a0, -1
  bnez a0, 1b

  /* The sum only has to be deterministic, QEMU checks nothing else */
  li a0, 0
  ret
