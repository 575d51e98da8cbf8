/* One VA, two ASIDs, two pieces of code. In ASID 2 the slot at 0x4000_0008 holds an add
   and its window stays in the micro-op cache. In ASID 1 the same slot holds a taken
   branch that trains the BTB, which has no ASID. Back in ASID 2 the cached window must
   run the add and its successor, never the branch target. M mode switches satp between
   the runs without sfence.vma.

   ASID 1  VA 0x4000_0000  PA 0x8020_0000   branch at 0x4000_0008
   ASID 2  VA 0x4000_0000  PA 0x8020_5000   add at 0x4000_0008 */

#define ROUNDS 12
#define INNER 30

  /* each ASID ran ROUNDS times, and the adds behind the branch never ran */
  .macro CHECK_COUNTS
  li t0, ROUNDS * INNER * 3
  bne a1, t0, m_bad
  li t0, ROUNDS * INNER
  bne a2, t0, m_bad
  .endm

#include "asid_switch.inc"

/* ASID 1 CODE */
  .section .vpage0, "ax"
  .option push
  .option norvc
asid1_entry:
  li s3, INNER
asid1_loop:
  addi a2, a2, 1
  j asid1_far
  addi a1, a1, 100
  addi a1, a1, 100
  .org 0x40
asid1_far:
  addi s3, s3, -1
  bnez s3, asid1_loop
  ecall
  .option pop

/* ASID 2 CODE */
  .section .vpage1, "ax"
  .option push
  .option norvc
asid2_entry:
  li s3, INNER
asid2_loop:
  add a1, a1, 1
  add a1, a1, 1
  addi a1, a1, 1
  addi s3, s3, -1
  bnez s3, asid2_loop
  ecall
  .option pop
