#include "test.h"

/* Groups of five 64-byte lines, laid out as in latency_skipped_line. The first line
   of a group ends in a jump over the second, so that only next-line prefetch brings
   the second in, and 16 KiB of plain code then moves the way prediction of every set
   off the skipped lines. An indirect jump then goes once to the start of each skipped
   line. Its first window holds the head (a segment load, or an addi with PLAIN_HEAD),
   then five 32-bit adds and a jump back that no block has run, which the BTB
   therefore misses at halfword 12 as the 7th instruction, past the first decode
   group. LAST_SLOT adds a sixth add, which moves the jump to halfword 14, and
   SHORT_FILL puts six c.addi in place of the adds, which moves it to halfword 8.
   STRADDLE_HEAD starts an addi at the last halfword of the line before, so that the
   head straddles into the window, and with LAST_SLOT the jump is then the 8th
   instruction at halfword 13. MISSED_RETURN calls the line and ends it in a return
   that the BTB misses in place of the jump. The first four groups hold an add with
   the jump right behind it, which trains the dispatch loop. */
#define GROUPS 160
#define PLAIN_LINES 3
#define GROUP_BYTES ((PLAIN_LINES + 2) * 64)
#define SWEEP_BYTES 16384
#define WARM_GROUPS 4

#if defined(LAST_SLOT) || defined(SHORT_FILL)
#define FILL_ADDS 6
#else
#define FILL_ADDS 5
#endif

#if defined(STRADDLE_HEAD)
#define TARGET_OFFSET 62
#else
#define TARGET_OFFSET 64
#endif

#if defined(MISSED_RETURN)
#define DISPATCH jalr t1
#define BACK ret
#else
#define DISPATCH jr t1
#define BACK j dispatch_back
#endif

  .bss
  .p2align 6
buffer:
  .skip 256

  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 16, e8, m1, ta, ma
  li a6, 0
  li a7, 0
  j chain

  /* DISPATCH */
  /* A new target each time, so every dispatch is a mispredict */
chain_done:
  la s1, chain + TARGET_OFFSET
  li s2, WARM_GROUPS + GROUPS
dispatch:
  mv t1, s1
  addi s1, s1, GROUP_BYTES
  DISPATCH
dispatch_back:
  addi s2, s2, -1
  bnez s2, dispatch

  /* RESULTS */
  li t0, GROUPS * FILL_ADDS
  bne a6, t0, fail
#if defined(PLAIN_HEAD) || defined(STRADDLE_HEAD)
  li t0, WARM_GROUPS + GROUPS
#else
  li t0, WARM_GROUPS
#endif
  bne a7, t0, fail
  MAIN_RETURN

  /* LINE GROUPS */
  .option push
  .option norvc
  .p2align 6
chain:
  .set group, 0
  .rept WARM_GROUPS + GROUPS

  /* chain line */
  .rept 15
  nop
  .endr
#if defined(STRADDLE_HEAD)
  .option push
  .option rvc
  c.j 1f
  .option pop
#else
  j 1f
#endif

  /* skipped line */
  .if group < WARM_GROUPS
  addi a7, a7, 1
  BACK
  .else
#if defined(PLAIN_HEAD) || defined(STRADDLE_HEAD)
  addi a7, a7, 1
#else
  vlseg4e8.v v8, (a1)
#endif
#if defined(SHORT_FILL)
  .option push
  .option rvc
  .rept FILL_ADDS
  c.addi a6, 1
  .endr
  .option pop
#else
  .rept FILL_ADDS
  addi a6, a6, 1
  .endr
#endif
  BACK
  .endif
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
