#include "test.h"

/* Eight branches on random bits per pass, each in a window of its own and taken to
   byte 30 of a window, where a vlseg2e32.v runs into the next window and a jump back
   follows it. Half of the targets cross a line as well, and the one in front of main
   crosses a 4 KiB page. An sfence.vma at the top of every pass empties the micro-op
   cache, and the code stays in the instruction cache. NO_FENCE leaves the fence out,
   PLAIN_HEAD puts a plain 32-bit addi in place of the segment load, and SHORT_HEAD a
   c.addi that ends the window. */
#define PASSES 1200
#define SEED 0x2545f4914f6cdd1d

  .bss
  .p2align 6
buffer:
  .skip 256

  .macro branch index
  .p2align 5
  srli t1, s0, \index
  andi t1, t1, 1
  bnez t1, taken_\index
back_\index:
  .endm

  .macro head
#if defined(PLAIN_HEAD)
  .option push
  .option norvc
  addi a2, a2, 1
  .option pop
#elif defined(SHORT_HEAD)
  c.addi a2, 1
#else
  vlseg2e32.v v4, (a1)
#endif
  .endm

  /* Window at byte offset within a line, head at its byte 30 */
  .macro target index, offset
  .p2align 6
  .if \offset
  .skip \offset
  .endif
  .rept 15
  c.nop
  .endr
taken_\index:
  head
  j back_\index
  .endm

  /* Last window of a page, in branch reach of the code that follows */
  .text
  .p2align 12
  .skip 4096 - 64
  target 7, 32

  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 4, e32, m1, ta, ma
  li s0, SEED
  li s2, PASSES

  .p2align 5
pass:
  addi s2, s2, -1
#ifndef NO_FENCE
  sfence.vma
#endif
  XORSHIFT s0, t1
  branch 0
  branch 1
  branch 2
  branch 3
  branch 4
  branch 5
  branch 6
  branch 7
  bnez s2, pass
  MAIN_RETURN

  target 0, 0
  target 1, 32
  target 2, 0
  target 3, 32
  target 4, 0
  target 5, 32
  target 6, 0

