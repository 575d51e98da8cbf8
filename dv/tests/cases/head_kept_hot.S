#include "test.h"

/* Indirect calls on random bits to 270 sites of 64 bytes, each behind four
   branches on random bits. A site is entered after 0 to 15 halfwords, runs a first
   instruction (32-bit addi, c.addi, vlseg4e8.v, vl1re8.v, vmv1r.v, or the
   straddler itself) and adds up to a 32-bit add at halfword 15, and leaves from
   halfword 1 of the next window by a jump to a return, a call or a return, which
   the BTB often misses behind such a straddler. The transfer is the 2nd to 17th
   instruction from the target. An sfence.vma every 8 calls keeps the sites out of
   the micro-op cache, unless built with NO_FENCE. Every add to a6 lies on the wrong
   path. */
#define CALLS 900
#define SITES 270
#define SEED 0x2545f4914f6cdd1d

  .macro W body:vararg
  .option push
  .option norvc
  \body
  .option pop
  .endm

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  .macro FIRST kind
  .if \kind == 0
  W addi a2, a2, 1
  .elseif \kind == 1
  c.addi a2, 1
  .elseif \kind == 2
  W vlseg4e8.v v8, (a1)
  .elseif \kind == 3
  W vl1re8.v v1, (a1)
  .elseif \kind == 4
  W vmv1r.v v2, v3
  .endif
  .endm

  /* Four branches on random bits, each skipping an add, which keep training busy */
  .macro BRANCHES
  .irp bit, 1, 2, 3, 4
  andi t2, s0, (1 << \bit)
  beqz t2, 1f
  c.addi a5, 1
1:
  .endr
  .endm

  .macro site_label n
site_\n:
  .endm

  .macro table_entry n
  .dword site_\n
  .endm

  /* Site n: first kind from bits of the index, transfer kind and lead halfwords */
  .macro SITE n
  .p2align 6
  .set fkind, (\n % 6)
  .set xkind, ((\n / 6) % 3)
  .set lead, (\n / 18)
  .if fkind == 5
  .set lead, 15
  .set size, 0
  .elseif fkind == 1
  .set size, 1
  .else
  .set size, 2
  .if lead > 13
  .set lead, 13
  .endif
  .endif
  .rept lead
  c.nop
  .endr
  site_label \n
  FIRST fkind
  .rept (15 - lead - size)
  c.addi a3, 1
  .endr
  W addi a3, a3, 1
  .if xkind == 0
  c.j 2f
  WRONG_PATH
2:
  c.jr ra
  .elseif xkind == 1
  W jal ra, call_leaf
  W jal x0, call_back
  .else
  c.jr ra
  .endif
  WRONG_PATH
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
  la s1, site_table
  li s2, CALLS

  /* RANDOM CALLS BEHIND FOUR RANDOM BRANCHES */
  .p2align 5
call_next:
  XORSHIFT s0, t1
  BRANCHES
  srli t1, s0, 29
  andi t1, t1, 511
  slli t1, t1, 3
  add t1, s1, t1
  ld t0, 0(t1)
  jalr ra, 0(t0)
call_back:
#ifndef NO_FENCE
  andi t1, s2, 7
  bnez t1, 1f
  sfence.vma
1:
#endif
  addi s2, s2, -1
  bnez s2, call_next

  bnez a6, fail
  MAIN_RETURN

  .p2align 5
call_leaf:
  c.addi a4, 1
  ret

  /* SITES */
  .set index, 0
  .altmacro
  .rept SITES
  SITE %index
  .set index, index + 1
  .endr
  .noaltmacro

  /* 512 entries over the sites, so that the low bits pick every site */
  .section .rodata
  .p2align 3
site_table:
  .set index, 0
  .altmacro
  .rept 512
  table_entry %(index % SITES)
  .set index, index + 1
  .endr
  .noaltmacro
