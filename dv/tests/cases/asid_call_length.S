/* One VA, two ASIDs, a call at halfword 6 of the same window in both. In ASID 1 it is a
   16-bit c.jalr, in ASID 2 a 32-bit jal, both to a function at 0x4000_0040 that
   returns. Each window stays in the micro-op cache under its own ASID, while the BTB,
   which has no ASID, holds the call with the length of the other ASID at the start of
   every round. The streamed window must push the return address after its own call.
   M mode switches satp between the runs without sfence.vma.

   ASID 1  VA 0x4000_0000  PA 0x8020_0000   c.jalr t4 at 0x4000_000c
   ASID 2  VA 0x4000_0000  PA 0x8020_5000   jal at 0x4000_000c */

#define ROUNDS 12
#define INNER 30

  /* each ASID called its own function INNER times a round */
  .macro CHECK_COUNTS
  li t0, ROUNDS * INNER
  bne a1, t0, m_bad
  bne a2, t0, m_bad
  .endm

#include "asid_switch.inc"

/* ASID 1 CODE */
  .section .vpage0, "ax"
  .option push
  .option norvc
asid1_entry:
  lui t4, 0x40000
  addi t4, t4, 0x40
  li s3, INNER
asid1_loop:
  .option rvc
  c.jalr t4
  .option norvc
  addi s3, s3, -1
  bnez s3, asid1_loop
  ecall
  .org 0x40
asid1_func:
  addi a2, a2, 1
  ret
  .option pop

/* ASID 2 CODE */
  .section .vpage1, "ax"
  .option push
  .option norvc
asid2_entry:
  lui t4, 0x40000
  addi t4, t4, 0x40
  li s3, INNER
asid2_loop:
  jal ra, asid2_func
  addi s3, s3, -1
  bnez s3, asid2_loop
  ecall
  .org 0x40
asid2_func:
  addi a1, a1, 1
  ret
  .option pop
