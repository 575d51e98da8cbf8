#include "test.h"

/* Whole-register moves behind branches that mispredict about half the time. The tests
   that run this program patch the move routine to more than 60 micro-ops.

   Each call site runs once per pass. Its line holds a move that the decoders build on
   the first pass, and it calls a function whose move the micro-op cache streams after
   the first call. The return lands at the start of the next line, which is cold on the
   first pass, and that window ends with a jump behind seven adds, more than one decode
   group, so pre-decode flushes the fetch side in full while a routine may still be
   under way. A hot loop then streams moves next to a branch whose pattern only P2
   learns, so P2 overrides blocks that fetch has already taken. */
#define PASSES 2
#define SITES 32
#define LOOPS 200
#define LFSR_TAPS 0x80200003

  .option norvc
  .option norelax

  /* Galois step of s2, with the new low bits in t1 */
  .macro LFSR mask
  srli t0, s2, 1
  andi t1, s2, 1
  neg t1, t1
  and t1, t1, s5
  xor s2, t0, t1
  andi t1, s2, \mask
  .endm

  /* 128 bytes: the call line, then the return line with its cold jump */
  .macro SITE
  .balign 64
  LFSR 1
  beqz t1, 1f
  addi a1, a1, 1
1:
  vmv2r.v v2, v4
  addi a2, a2, 1
  addi a2, a2, 1
  addi a2, a2, 1
  addi a2, a2, 1
  addi a2, a2, 1
  addi a2, a2, 1
  jal ra, hot_move
  addi a3, a3, 1
  addi a3, a3, 1
  addi a3, a3, 1
  addi a3, a3, 1
  addi a3, a3, 1
  addi a3, a3, 1
  addi a3, a3, 1
  j 2f
  .balign 64
2:
  .endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  vsetivli t0, 4, e32, m1, ta, ma
  li s2, 0x1d872b41
  li s5, LFSR_TAPS
  li s3, PASSES
  li s6, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0

pass:
  j sites

  .balign 64
sites:
  .rept SITES
  SITE
  .endr
  addi s3, s3, -1
  beqz s3, hot_start
  j sites

hot_start:
  li s4, LOOPS
  .balign 64
hot:
  LFSR 4
  bnez t1, 1f
  addi a1, a1, 1
1:
  vmv1r.v v1, v2
  addi a5, a5, 1
  /* taken on three of four iterations */
  andi t2, s4, 3
  beqz t2, 2f
  addi a5, a5, 3
2:
  vmv8r.v v16, v8
  addi s4, s4, -1
  bnez s4, hot

  /* a2 and a3 each took six and seven adds per site and pass */
  li t0, PASSES * SITES * 6
  bne a2, t0, fail
  li t0, PASSES * SITES * 7
  bne a3, t0, fail
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
fail:
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 1
  ret

  /* The streamed move, behind a branch of its own */
  .balign 64
hot_move:
  LFSR 2
  beqz t1, 1f
  addi a4, a4, 1
1:
  vmv4r.v v8, v12
  ret
