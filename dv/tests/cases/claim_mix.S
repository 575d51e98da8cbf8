#include "test.h"

/* Indirect calls on random bits to 32 sites. A site is entered after 0 to 3
   halfwords, runs 0 to 3 adds, one or two microcoded instructions and more adds up to
   a 32-bit add at halfword 15, and leaves from halfword 1 of the next window by a
   return or a jump that the BTB never holds behind such a straddler. Every add to a6
   lies on the wrong path. */
#define CALLS 1500
#define SITES 32
#define SEED 0x5851f42d4c957f2d

  .macro WRONG_PATH
  c.addi a6, 7
  .endm

  .macro site_label n
site_\n:
  .endm

  .macro table_entry n
  .dword site_\n
  .endm

  .bss
  .p2align 6
buffer:
  .skip 256

  .text
  MAIN_ENTRY
  la a1, buffer
  vsetivli t0, 4, e32, m1, ta, ma
  li a6, 0
  li s0, SEED
  la s1, site_table
  li s2, CALLS

  /* RANDOM CALLS, XORSHIFT64 WITHOUT BRANCHES */
  .p2align 5
1:
  XORSHIFT s0, t1
  srli t1, s0, 29
  andi t1, t1, SITES - 1
  slli t1, t1, 3
  add t1, s1, t1
  ld t0, 0(t1)
  jalr ra, 0(t0)
  addi s2, s2, -1
  bnez s2, 1b

  bnez a6, fail
  MAIN_RETURN

  /* SHARED EXIT OF THE JUMPING SITES */
  .p2align 5
site_exit:
  c.addi a3, 1
  ret

  /* SITES */
  /* Lead halfwords from bits 1:0 of the index, adds in front from bits 3:2, the
     routine from the index modulo 5, a second move on every third site, and a return
     on even sites */
  .set index, 0
  .rept SITES
  .p2align 5
  .rept (index & 3)
  c.nop
  .endr
  .altmacro
  site_label %index
  .noaltmacro
  .rept ((index >> 2) & 3)
  c.addi a2, 1
  .endr
  .if (index % 5) == 0
  vmv1r.v v1, v2
  .elseif (index % 5) == 1
  vlseg2e32.v v4, (a1)
  .elseif (index % 5) == 2
  vl1re8.v v1, (a1)
  .elseif (index % 5) == 3
  vmv2r.v v2, v4
  .else
  vlseg3e32.v v8, (a1)
  .endif
  .set second, 0
  .if (index % 3) == 0
  vmv1r.v v3, v5
  .set second, 2
  .endif
  .rept (13 - (index & 3) - ((index >> 2) & 3) - second)
  c.addi a2, 1
  .endr
  .option push
  .option norvc
  addi a3, a3, 1
  .option pop
  .if (index & 1)
  c.j site_exit
  .else
  c.jr ra
  .endif
  WRONG_PATH
  .set index, index + 1
  .endr

  .section .rodata
  .p2align 3
site_table:
  .set index, 0
  .altmacro
  .rept SITES
  table_entry %index
  .set index, index + 1
  .endr
  .noaltmacro
