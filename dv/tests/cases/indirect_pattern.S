#include "test.h"

/* An indirect call whose target follows i mod 4, with two branches on the low bits of
   i just before it, so that the global history tells the four targets apart */
#define ROUNDS 1500

  .section .rodata
  .p2align 3
targets:
  .dword leaf0, leaf1, leaf2, leaf3

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, ROUNDS
  li s1, 0
  la s2, targets
  li a0, 0
  .p2align 5
loop:
  andi t1, s1, 1
  beqz t1, 1f
  addi a1, a1, 1
1:
  andi t1, s1, 2
  beqz t1, 2f
  addi a2, a2, 1
2:
  andi t1, s1, 3
  slli t1, t1, 3
  add t1, t1, s2
  ld t1, 0(t1)
  jalr ra, t1
  addi s1, s1, 1
  addi s0, s0, -1
  bnez s0, loop
  li t0, ROUNDS / 4 * 10
  bne a0, t0, 3f
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
3:
  li a0, 1
  j test_fail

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
  addi a0, a0, 4
  ret
