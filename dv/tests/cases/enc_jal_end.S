#include "test.h"

/* Windows that end a block at a taken jal x0, 12 (0x00c0006f), which skips two adds
   that write registers no branch reads. On even sites the jal straddles halfword 15,
   on odd sites it sits at halfword 12. The jump target holds a branch on a random bit
   and a jump to the next site. The encoding-match tests turn the jal into a routine
   once the loop is trained, so that the block predicted taken at the jal ends in a
   routine and the younger blocks behind it redirect. */
#define SITES 48
#define PASSES 60
#define SEED 0x9e3779b97f4a7c15

  .text
  MAIN_ENTRY
  li s0, SEED
  li s2, PASSES

pass:
  XORSHIFT s0, t0

  .set index, 0
  .rept SITES
  .p2align 5
4:
  .if (index & 1) == 0

  /* JAL AT HALFWORD 15 */
  .rept 15
  c.addi a2, 1
  .endr
  .option push
  .option norvc
  jal x0, 2f
  addi t1, t1, 1
  addi t2, t2, 1
  .option pop

  .else

  /* JAL AT HALFWORD 12 */
  .rept 12
  c.addi a2, 1
  .endr
  .option push
  .option norvc
  jal x0, 2f
  addi t1, t1, 1
  addi t2, t2, 1
  .option pop

  .endif

  /* TARGET, A BRANCH ON A RANDOM BIT AND THE JUMP ON */
2:
  andi a4, s0, (1 << (index % 11))
  c.beqz a4, 3f
  c.addi a3, 1
3:
  c.j 4f
  c.addi a3, 7
  .set index, index + 1
  .endr

  .p2align 5
4:

  addi s2, s2, -1
  beqz s2, done
  j pass

done:
  MAIN_RETURN
