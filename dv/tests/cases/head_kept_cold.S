#include "test.h"

/* Indirect calls, each to a new target, into 576 cold sites of 128 bytes. A site
   holds a direct jump, a call or a return that no predictor has seen, as the 1st
   to 16th instruction from the target. In front of it are a first instruction of
   one of six kinds (32-bit addi, c.addi, a straddler at byte 30, vlseg4e8.v,
   vl1re8.v or vmv1r.v) and adds, all 16-bit in the first half of the sites and
   every other one 32-bit in the second. The calls step through the sites by a
   stride coprime with their count, so each is entered once and the indirect target
   is new on every call. Every add to a6 lies on the wrong path. */
#define KINDS 6
#define POSITIONS 16
#define SHAPES (3 * KINDS * POSITIONS)
#define SITES (2 * SHAPES)
#define STRIDE 97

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
  W addi a2, a2, 1
  .elseif \kind == 1
  c.addi a2, 1
  .elseif \kind == 2
  W addi a2, a2, 3
  .elseif \kind == 3
  W vlseg4e8.v v8, (a1)
  .elseif \kind == 4
  W vl1re8.v v1, (a1)
  .else
  W vmv1r.v v2, v3
  .endif
  .endm

  .macro FILL count
  .set odd, 0
  .rept \count
  .if (odd * wide)
  W addi a3, a3, 1
  .else
  c.addi a3, 1
  .endif
  .set odd, 1 - odd
  .endr
  .endm

  /* Jump (0) to a return behind it, call (1) or return (2), 16-bit when short, calls
     always 32-bit */
  .macro XFER kind, short
  .if \kind == 0
  .if \short
  c.j 2f
  .else
  W jal x0, 2f
  .endif
  WRONG_PATH
2:
  c.jr ra
  .elseif \kind == 1
  W jal ra, call_leaf
  W jal x0, call_back
  .else
  .if \short
  c.jr ra
  .else
  W jalr x0, 0(ra)
  .endif
  .endif
  WRONG_PATH
  .endm

  .macro site_label n
site_\n:
  .endm

  .macro table_entry n
  .dword site_\n
  .endm

  /* Site n: fill, transfer kind, first kind and position from the index. A straddler
     first instruction, or a transfer at position 1 of that kind, sits at byte 30. */
  .macro SITE n
  .p2align 7
  .set wide, (\n / SHAPES)
  .set xkind, ((\n % SHAPES) / (KINDS * POSITIONS))
  .set fkind, ((\n / POSITIONS) % KINDS)
  .set pos, ((\n % POSITIONS) + 1)
  .if fkind == 2
  .rept 15
  c.nop
  .endr
  .endif
  site_label \n
  .if pos > 1
  FIRST fkind
  FILL (pos - 2)
  .endif
  XFER xkind, ((pos + fkind) & 1)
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
  li a4, 0
  la s1, site_table
  li s2, 0
  li s3, SITES

  /* ONE CALL PER SITE */
  .p2align 5
call_next:
  slli t1, s2, 3
  add t1, s1, t1
  ld t0, 0(t1)
  jalr ra, 0(t0)
call_back:
  addi s2, s2, STRIDE
  li t2, SITES
  bltu s2, t2, 1f
  sub s2, s2, t2
1:
  addi s3, s3, -1
  bnez s3, call_next

  li t2, 2 * KINDS * POSITIONS
  bne a4, t2, fail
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
