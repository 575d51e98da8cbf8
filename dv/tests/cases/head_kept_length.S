#include "test.h"

/* Rounds of indirect calls on random bits to 192 sites of 64 bytes. A site holds a
   jump, an indirect call or a return as the 1st to 16th instruction from the target,
   behind a c.addi, a 32-bit addi, vlseg4e8.v or vl1re8.v and c.addi adds. After every
   round the four bytes of each transfer are copied from a shadow copy that holds the
   other length at the same halfword, followed by fence.i, so that an entry learned
   in one round is a block end of the wrong length in the next. Every add to a6 lies
   on the wrong path. */
#define ROUNDS 6
#define CALLS 192
#define KINDS 4
#define POSITIONS 16
#define SITES (3 * KINDS * POSITIONS)
#define SEED 0x6a09e667f3bcc909

  .option norelax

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
  c.addi a2, 1
  .elseif \kind == 1
  W addi a2, a2, 1
  .elseif \kind == 2
  W vlseg4e8.v v8, (a1)
  .else
  W vl1re8.v v1, (a1)
  .endif
  .endm

  /* Four bytes: c.j, c.jalr t1 or c.jr ra with c.nop, or jal, jalr ra or ret */
  .macro XFER kind, short
  .if \kind == 0
  .if \short
  c.j 2f
  c.nop
  .else
  W jal x0, 2f
  .endif
  .elseif \kind == 1
  .if \short
  c.jalr t1
  c.nop
  .else
  W jalr ra, 0(t1)
  .endif
  .else
  .if \short
  c.jr ra
  c.nop
  .else
  W jalr x0, 0(ra)
  .endif
  .endif
  .endm

  .macro label_of prefix, n
\prefix\n:
  .endm

  .macro dword_of prefix, n
  .dword \prefix\n
  .endm

  /* Site n: transfer kind, first kind and position from the index. A 32-bit first
     instruction leaves room for 15 positions, so position 16 is moved to 15. */
  .macro SITE prefix, n, swap
  .p2align 6
  .set xkind, (\n / (KINDS * POSITIONS))
  .set fkind, ((\n / POSITIONS) % KINDS)
  .set pos, ((\n % POSITIONS) + 1)
  .if (fkind != 0) && (pos == 16)
  .set pos, 15
  .endif
  .set short, (((\n / 2) + \swap) & 1)
  .ifc \prefix, xfer_
  label_of site_, \n
  .endif
  .if pos > 1
  FIRST fkind
  .rept (pos - 2)
  c.addi a3, 1
  .endr
  .endif
  label_of \prefix, \n
  XFER xkind, short
  .if xkind == 1
  W jal x0, call_back
  .else
  WRONG_PATH
2:
  c.jr ra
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
  la t1, call_leaf
  li a6, 0
  li s0, SEED
  la s1, site_table
  li s4, ROUNDS

round:
  li s2, CALLS

  /* RANDOM CALLS */
  .p2align 5
call_next:
  XORSHIFT s0, t2
  srli t2, s0, 29
  andi t2, t2, 255
  slli t2, t2, 3
  add t2, s1, t2
  ld t0, 0(t2)
  jalr ra, 0(t0)
call_back:
  addi s2, s2, -1
  bnez s2, call_next

  /* SWAP THE TRANSFER OF EVERY SITE WITH ITS SHADOW */
  la a4, xfer_table
  li a5, SITES
swap:
  ld t3, 0(a4)
  ld t4, 8(a4)
  lhu t5, 0(t3)
  lhu t6, 0(t4)
  sh t6, 0(t3)
  sh t5, 0(t4)
  lhu t5, 2(t3)
  lhu t6, 2(t4)
  sh t6, 2(t3)
  sh t5, 2(t4)
  addi a4, a4, 16
  addi a5, a5, -1
  bnez a5, swap
  fence.i

  addi s4, s4, -1
  bnez s4, round

  bnez a6, fail
  MAIN_RETURN

  .p2align 5
call_leaf:
  c.addi a2, 1
  ret

  /* SITES AND THEIR SHADOWS */
  .altmacro
  .set index, 0
  .rept SITES
  SITE xfer_, %index, 0
  .set index, index + 1
  .endr
  .set index, 0
  .rept SITES
  SITE shadow_, %index, 1
  .set index, index + 1
  .endr
  .noaltmacro

  .section .rodata
  .p2align 3
site_table:
  .altmacro
  .set index, 0
  .rept 256
  dword_of site_, %(index % SITES)
  .set index, index + 1
  .endr
  .noaltmacro

xfer_table:
  .altmacro
  .set index, 0
  .rept SITES
  dword_of xfer_, %index
  dword_of shadow_, %index
  .set index, index + 1
  .endr
  .noaltmacro
