#include "test.h"

/* A loop of six conditional branches on random bits, each skipping three 16- and
   32-bit adds, so that most blocks hold two conditional branches and half of them
   mispredict. Two taken targets start with vlseg4e8.v and one with vl1re8.v. An
   indirect jump on two more random bits then goes to one of four short tails. The
   loop branch is taken five times in six and is followed by an sfence.vma, unless
   built with NO_FENCE, and a jump back. Every add to a6 lies on the wrong path. */
#define PASSES 400
#define SEED 0x9e3779b97f4a7c15

  .macro W body:vararg
  .option push
  .option norvc
  \body
  .option pop
  .endm

  /* Taken target: a segment load (0), a whole-register load (1), c.addi (2) or a
     32-bit addi (3) */
  .macro SKIP3 bit, kind
  andi t2, s0, (1 << \bit)
  bnez t2, 1f
  c.addi a2, 1
  W addi a3, a3, 1
  c.addi a2, 1
1:
  .if \kind == 0
  W vlseg4e8.v v8, (a1)
  .elseif \kind == 1
  W vl1re8.v v1, (a1)
  .elseif \kind == 2
  c.addi a4, 1
  .else
  W addi a4, a4, 1
  .endif
  .endm

  .bss
  .p2align 6
buffer:
  .skip 256

  .text
  MAIN_ENTRY
  la a1, buffer
  vsetvli t0, zero, e8, m1, ta, ma
  li a6, 0
  li s0, SEED
  li s2, PASSES
  la s1, tails

  .p2align 5
pass:
  li s3, 6
inner:
  XORSHIFT s0, t1
  SKIP3 0, 0
  SKIP3 1, 2
  SKIP3 2, 1
  SKIP3 3, 3
  SKIP3 4, 0
  SKIP3 5, 2

  /* INDIRECT TAIL */
  srli t2, s0, 6
  andi t2, t2, 3
  slli t2, t2, 3
  add t2, s1, t2
  ld t2, 0(t2)
  jr t2
tail_join:
  addi s3, s3, -1
  bnez s3, inner
#ifndef NO_FENCE
  sfence.vma
#endif
  addi s2, s2, -1
  beqz s2, done
  j pass

done:
  bnez a6, fail
  MAIN_RETURN

  .p2align 5
tail_0:
  c.addi a5, 1
  j tail_join
  c.addi a6, 7
tail_1:
  W addi a5, a5, 2
  c.addi a5, 1
  j tail_join
  c.addi a6, 7
  .p2align 5
tail_2:
  vmv1r.v v2, v3
  j tail_join
  c.addi a6, 7
tail_3:
  c.addi a5, 3
  W addi a5, a5, 1
  c.addi a5, 1
  j tail_join
  c.addi a6, 7

  .section .rodata
  .p2align 3
tails:
  .dword tail_0, tail_1, tail_2, tail_3
