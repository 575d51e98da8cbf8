#include "test.h"
#include "paging.h"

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

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define ROOT1_PA 0x80100000
#define ROOT2_PA 0x80103000
#define SATP1 ((8 << 60) | (1 << 44) | (ROOT1_PA >> 12))
#define SATP2 ((8 << 60) | (2 << 44) | (ROOT2_PA >> 12))

#define CAUSE_ECALL_S 9

/* PAGE TABLES */
  .section .pagetables, "a"
  PTE 0, 1, 0x80101000, PTE_V
  PTE 1, 0, 0x80102000, PTE_V
  PTE 2, 0, 0x80200000, CODE_FLAGS
  PTE 3, 1, 0x80104000, PTE_V
  PTE 4, 0, 0x80105000, PTE_V
  PTE 5, 0, 0x80205000, CODE_FLAGS
  .org 6 * 0x1000

/* MACHINE MODE */
  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  li s1, ROUNDS
  li s2, 0
  li a1, 0
  li a2, 0
  li t0, SATP2
  csrw satp, t0
  sfence.vma
  j m_enter

  .p2align 2
m_handler:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, m_bad
  /* the run that just ended used ASID 2 when s2 is even */
  andi t0, s2, 1
  addi s2, s2, 1
  bnez t0, m_to_asid2
  li t0, SATP1
  csrw satp, t0
  j m_enter
m_to_asid2:
  addi s1, s1, -1
  beqz s1, m_done
  li t0, SATP2
  csrw satp, t0
m_enter:
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, 0x40000000
  csrw mepc, t0
  mret
m_bad:
  li a0, 2
  j test_fail
m_done:
  csrw satp, zero
  sfence.vma
  /* each ASID called its own function INNER times a round */
  li t0, ROUNDS * INNER
  bne a1, t0, m_bad
  bne a2, t0, m_bad
  li a0, 0
  j test_pass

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
