#include "test.h"
#include "paging.h"

/* Sv39 code on a chain of 4 KiB pages, run from S mode under ASID 0xa1, then the same
   VAs under ASID 0 with other code, 16 rounds. Each chain page starts with an
   sfence.vma of ASID 0xa1 alone and ends with a satp write of the value it already
   holds, so fetch runs on into the next page, which misses the TLB, while the write
   waits to serialize. The code pages sit behind the tables in the page-table section,
   at fixed physical addresses, and use only PC-relative transfers.

   ASID 0xa1  VA 0x4000_0000 + k * 0x1000  PA 0x8010_8000 + k * 0x1000, k = 0 to 8
   ASID 0     VA 0x4000_0000 + k * 0x1000  PA 0x8011_8000 + k * 0x1000, k = 0 to 8

   M mode switches satp between the two runs with no fence, so TLB entries of ASID 0
   made during the chain would still be there for the second run. A full fence starts
   each round. */

#define ROUNDS 16
#define CHAIN_PAGES 8

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define ASID_A 0xa1
#define ROOT_A_PA 0x80100000
#define ROOT_B_PA 0x80103000
#define SATP_A ((8 << 60) | (ASID_A << 44) | (ROOT_A_PA >> 12))
#define SATP_B ((8 << 60) | (ROOT_B_PA >> 12))

#define CHAIN_A_OFFSET 0x8000
#define CHAIN_B_OFFSET 0x18000
#define CHAIN_A_PA (ROOT_A_PA + CHAIN_A_OFFSET)
#define CHAIN_B_PA (ROOT_A_PA + CHAIN_B_OFFSET)
#define CHAIN_VA 0x40000000

#define CAUSE_ECALL_S 9

/* MACHINE MODE */
  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  li s0, ASID_A
  li s1, ROUNDS
  li s2, 0
  li a1, 0
  li a2, 0

m_round:
  li t0, SATP_A
  csrw satp, t0
  sfence.vma
  j m_enter

  .p2align 2
m_handler:
  csrr t1, mcause
  li t2, CAUSE_ECALL_S
  bne t1, t2, m_bad
  xori s2, s2, 1
  beqz s2, m_round_end
  li t0, SATP_B
  csrw satp, t0
  j m_enter
m_round_end:
  addi s1, s1, -1
  bnez s1, m_round
  li t1, ROUNDS * CHAIN_PAGES * 6
  bne a1, t1, m_bad
  li t1, ROUNDS * (CHAIN_PAGES + 1) * 2
  bne a2, t1, m_bad
  csrw satp, zero
  sfence.vma
  li a0, 0
  j test_pass
m_bad:
  li a0, 2
  j test_fail

/* S mode at the chain's first page, with t0 holding satp */
m_enter:
  li t1, MSTATUS_MPP
  csrc mstatus, t1
  li t1, MSTATUS_MPP_S
  csrs mstatus, t1
  li t1, CHAIN_VA
  csrw mepc, t1
  mret

/* PAGE TABLES AND PAGED CODE */
  .section .pagetables, "ax"
  PTE 0, 1, 0x80101000, PTE_V
  PTE 1, 0, 0x80102000, PTE_V
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8
  PTE 2, \k, (CHAIN_A_PA+\k*0x1000), CODE_FLAGS
  .endr
  PTE 3, 1, 0x80104000, PTE_V
  PTE 4, 0, 0x80105000, PTE_V
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8
  PTE 5, \k, (CHAIN_B_PA+\k*0x1000), CODE_FLAGS
  .endr

  /* Chain of ASID 0xa1 */
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  .org CHAIN_A_OFFSET + \k * 0x1000
  sfence.vma zero, s0
  j 1f
  .org CHAIN_A_OFFSET + \k * 0x1000 + 0xff0
1:
  .rept 6
  c.addi a1, 1
  .endr
  csrrw x0, satp, x5
  .endr
  .org CHAIN_A_OFFSET + CHAIN_PAGES * 0x1000
  ecall

  /* Same VAs under ASID 0 */
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  .org CHAIN_B_OFFSET + \k * 0x1000
  c.addi a2, 1
  c.addi a2, 1
  j 1f
  .org CHAIN_B_OFFSET + \k * 0x1000 + 0xffc
1:
  c.nop
  c.nop
  .endr
  .org CHAIN_B_OFFSET + CHAIN_PAGES * 0x1000
  c.addi a2, 1
  c.addi a2, 1
  ecall
