#include "test.h"

/* Six branches on random bits per iteration, each skipping three ALU instructions of
   both lengths, and two of their targets starting with a vlseg4e8.v. The loop runs six
   iterations and is followed by an sfence.vma and a jump back, so that the first
   iteration after the fence misses in the micro-op cache while the instruction cache
   holds the code. PLAIN_HEAD puts a plain 32-bit addi in place of the segment loads. */
#define PASSES 1400
#define ITERATIONS 6
#define SEED 0x853c49e6748fea9b

  .bss
  .p2align 6
buffer:
  .skip 256

  .macro wide op:vararg
  .option push
  .option norvc
  \op
  .option pop
  .endm

  .macro head
#ifdef PLAIN_HEAD
  wide addi a5, a5, 3
#else
  vlseg4e8.v v8, (a1)
#endif
  .endm

  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 16, e8, m1, ta, ma
  li s0, SEED
  li s2, PASSES

  .p2align 5
pass:
  addi s2, s2, -1
  bltz s2, done
  li s1, ITERATIONS

loop:
  XORSHIFT s0, t1

  /* Branch 0, 32-bit */
  wide andi t1, s0, 1
  bnez t1, skip_0
  c.addi a2, 1
  wide xor a3, a3, a2
  c.add a4, a3
skip_0:
  wide add a2, a2, a4

  /* Branch 1, 16-bit, to a segment load */
  wide andi a0, s0, 2
  c.bnez a0, skip_1
  wide addi a3, a3, 5
  c.xor a4, a2
  c.addi a5, -1
skip_1:
  head
  c.add a3, a5

  /* Branch 2, 32-bit */
  wide andi t1, s0, 4
  bnez t1, skip_2
  c.mv a2, a3
  c.addi a4, 7
  wide sub a5, a5, a2
skip_2:
  c.and a2, a4

  /* Branch 3, 16-bit */
  wide andi a0, s0, 8
  c.bnez a0, skip_3
  wide or a3, a3, a4
  wide addi a2, a2, -3
  c.add a5, a2
skip_3:
  wide xor a4, a4, a5
  c.addi a3, 2

  /* Branch 4, 32-bit, to a segment load */
  wide andi t1, s0, 16
  bnez t1, skip_4
  c.addi a4, 1
  c.sub a5, a3
  wide slli a2, a2, 1
skip_4:
  head

  /* Branch 5, 16-bit */
  wide andi a0, s0, 32
  c.bnez a0, skip_5
  c.or a3, a2
  wide add a4, a4, a5
  c.addi a2, 9
skip_5:
  c.add a5, a4

  addi s1, s1, -1
  bnez s1, loop

  /* The fence and the jump back start a window of their own. No mispredict target
     then shares a window with the jump, which the BTB misses early on and which
     would cost a pre-decode redirect in a first block. */
  .p2align 5
  sfence.vma
  j pass

done:
  MAIN_RETURN
