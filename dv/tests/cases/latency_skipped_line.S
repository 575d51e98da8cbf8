#include "test.h"

/* Groups of five 64-byte lines. The first line of a group ends in a jump over the
   second, so that next-line prefetch brings the second into the instruction cache
   without running it, and the three lines after it are plain code that the chain
   runs. A 16 KiB run of plain code then fills a line into every cache set, which
   moves each set's way prediction off the skipped lines. An indirect jump then goes
   once to the start of each skipped line, where an eight-field segment load heads
   the first window and the second window begins with a jump back, which no block
   has run and the BTB therefore misses. The load has eight fields, so that its
   routine is still in the sequencer when pre-decode finds the jump. The plain lines
   keep every branch that the BTB holds out of the blocks predicted before that, and
   the first four groups hold an add in place of the load, which trains the dispatch
   loop before the measured targets. */
#define GROUPS 128
#define PLAIN_LINES 3
#define GROUP_BYTES ((PLAIN_LINES + 2) * 64)
#define FILL_ADDS 7
#define SWEEP_BYTES 16384
#define WARM_GROUPS 4

  .bss
  .p2align 6
buffer:
  .skip 256

  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 4, e32, m1, ta, ma
  li a6, 0
  li a7, 0
  j chain

  /* DISPATCH */
  /* A new target each time, so every dispatch is a mispredict */
chain_done:
  la s1, chain + 64
  li s2, WARM_GROUPS + GROUPS
dispatch:
  mv t1, s1
  addi s1, s1, GROUP_BYTES
  jr t1
dispatch_back:
  addi s2, s2, -1
  bnez s2, dispatch

  /* RESULTS */
  li t0, GROUPS * FILL_ADDS
  bne a6, t0, fail
  li t0, WARM_GROUPS
  bne a7, t0, fail
  MAIN_RETURN

  /* LINE GROUPS */
  .option push
  .option norvc
  .p2align 6
chain:
  .set group, 0
  .rept WARM_GROUPS + GROUPS
  .rept 15
  nop
  .endr
  j 1f
  .if group < WARM_GROUPS
  addi a7, a7, 1
  .else
  vlseg8e32.v v8, (a1)
  .rept FILL_ADDS
  addi a6, a6, 1
  .endr
  .endif
  j dispatch_back
  .p2align 6
1:
  .rept PLAIN_LINES * 16
  nop
  .endr
  .set group, group + 1
  .endr

  /* WAY PREDICTION SWEEP */
  .rept SWEEP_BYTES / 4
  nop
  .endr
  j chain_done
  .option pop
