#include "test.h"

/* A call or a jump at every halfword of a 32-byte window, 16-bit in one site and
   32-bit in another. The sites run until the predictor has learned them, and then the
   four bytes at each site are rewritten so that the transfer starts at the same
   halfword with the other length, followed by fence.i. A call predicted with its old
   length would push a wrong return address. */
#define TRAIN_PASSES 12
#define AFTER_PASSES 12
#define SITES 64
#define CALL_SITES 32

  .option norelax

  .macro W body:vararg
  .option push
  .option norvc
  \body
  .option pop
  .endm

  /* Four bytes at halfword slot: c.jalr t1 or c.j with c.nop, or jalr ra or jal */
  .macro XFER short, call
  .if \call
  .if \short
  c.jalr t1
  c.nop
  .else
  W jalr ra, 0(t1)
  .endif
  .else
  .if \short
  c.j 1f
  c.nop
  .else
  W jal zero, 1f
  .endif
  .endif
  .endm

  /* One site per 64 bytes, left by a jump to the next site's label 1 */
  .macro SITE slot, short, call
  .p2align 6
1:
  .rept \slot
  c.nop
  .endr
  XFER \short, \call
  .if \call
  W jal zero, 1f
  .endif
  .endm

  .macro SITES_OF swap
  .irp call, 1, 0
  .irp wide, 0, 1
  .irp slot, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  SITE \slot, (\wide == \swap), \call
  .endr
  .endr
  .endr
  .endm

  MAIN_ENTRY
  la t1, leaf
  li s2, TRAIN_PASSES
  li s3, 0
  li s4, 0

pass:
  j sites

chain_done:
  addi s2, s2, -1
  bnez s2, pass
  bnez s3, finish

  /* Swap the four bytes of every site with those of the shadow copy */
  la a0, sites
  la a1, shadow
  li a2, 0
  li a6, SITES
rewrite:
  andi a3, a2, 15
  slli a3, a3, 1
  slli a4, a2, 6
  add a3, a3, a4
  add a4, a0, a3
  add a5, a1, a3
  lhu t2, 0(a5)
  sh t2, 0(a4)
  lhu t2, 2(a5)
  sh t2, 2(a4)
  addi a2, a2, 1
  blt a2, a6, rewrite
  fence.i

  li s3, 1
  li s2, AFTER_PASSES
  j pass

finish:
  li t0, (TRAIN_PASSES + AFTER_PASSES) * CALL_SITES
  bne s4, t0, fail
  MAIN_RETURN

  .p2align 5
leaf:
  addi s4, s4, 1
  ret

  /* Label 1 after the last site of each copy ends its chain */
  .p2align 6
sites:
  SITES_OF 0
  .p2align 6
1:
  j chain_done

  .p2align 6
shadow:
  SITES_OF 1
  .p2align 6
1:
  j chain_done
