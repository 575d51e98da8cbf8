#include "test.h"

/* Indirect calls on random bits to 256 targets, each in a window of its own that
   returns within the window. There are more target blocks than the micro-BTB holds,
   so it mostly misses a target and gives the window end, while the BTB gives the
   return. An sfence.vma at the top of every pass empties the micro-op cache, and the
   code stays in the instruction cache. NO_FENCE leaves the fence out, so the targets
   hit in the micro-op cache. */
#define PASSES 300
#define CALLS_PER_PASS 8
#define SEED 0x9e3779b97f4a7c15

  .bss
  .p2align 6
buffer:
  .skip 64

  /* Labels and references by the value of index, which .altmacro expands with % */
  .macro target_label n
target_\n:
  .endm

  .macro call_label n
  jal ra, target_\n
  .endm

  .macro table_entry n
  .dword target_\n
  .endm

  MAIN_ENTRY
  la a1, buffer
  li a0, 1
  li a3, 0
  vsetivli t0, 4, e32, m1, ta, ma

  /* Direct calls to every target in order, which train the BTB without a mispredict */
  .set index, 0
  .altmacro
  .rept 256
  call_label %index
  .set index, index + 1
  .endr
  .noaltmacro

  /* Random calls, xorshift64 without branches */
  li s0, SEED
  la s1, call_table
  li s2, PASSES

  .p2align 5
pass:
#ifndef NO_FENCE
  sfence.vma
#endif
  li s3, CALLS_PER_PASS
1:
  XORSHIFT s0, t1
  srli t1, s0, 24
  andi t1, t1, 255
  slli t1, t1, 3
  add t1, s1, t1
  ld t0, 0(t1)
  jalr ra, 0(t0)
  addi s3, s3, -1
  bnez s3, 1b
  addi s2, s2, -1
  bnez s2, pass
  MAIN_RETURN

  /* TARGETS */
  /* Kind from bits 1:0 of the index, lead halfwords from bits 4:2, and a second
     instruction before the return when bit 5 is set */
  .set index, 0
  .rept 256
  .p2align 5
  .rept ((index >> 2) & 7)
  c.nop
  .endr
  .altmacro
  target_label %index
  .noaltmacro
  .if (index & 3) == 0
  .option push
  .option norvc
  add a3, a3, a0
  .option pop
  .elseif (index & 3) == 1
  c.add a3, a0
  .elseif (index & 3) == 2
  vlseg2e32.v v4, (a1)
  .else
  vl1re8.v v1, (a1)
  .endif
  .if (index >> 5) & 1
  c.addi a3, 1
  .endif
  ret
  .set index, index + 1
  .endr

  .section .rodata
  .p2align 3
call_table:
  .set index, 0
  .altmacro
  .rept 256
  table_entry %index
  .set index, index + 1
  .endr
  .noaltmacro
