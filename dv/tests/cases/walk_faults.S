#include "test.h"
#include "paging.h"

/* Sv39 in S mode. Each round calls into pages of every size that must fault: a leaf
   without X, without A or with U set, a misaligned superpage, an invalid entry and a
   leaf beyond the physical address space, and on 4 KiB pages also a writable leaf
   without read and a pointer at level 0, then a VA that is not sign-extended. Good
   4 KiB, 2 MiB and 1 GiB pages hold leaf functions. Odd rounds flush the TLB first, so
   every walk repeats. The M-mode handler checks the address and returns to the caller.
   menvcfg.ADUE is cleared so that QEMU faults on a clear A bit, as the ITLB does. */
#define ROUNDS 8
#define FAULTS_PER_ROUND 20

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define GIGA_FLAGS (CODE_FLAGS | PTE_W | PTE_D)
#define NO_X_FLAGS (PTE_V | PTE_R | PTE_A)
#define NO_A_FLAGS (PTE_V | PTE_R | PTE_X)
#define USER_FLAGS (CODE_FLAGS | PTE_U)
#define W_NO_R_FLAGS (PTE_V | PTE_W | PTE_X | PTE_A)
#define ROOT_PA 0x80100000
#define SATP_VALUE ((8 << 60) | (ROOT_PA >> 12))
#define FAR_PPN (1 << 43)

#define MENVCFG 0x30a
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ECALL_S 9
#define CAUSE_FETCH_PAGE 12

  .macro FAR_PTE table, index
  .org \table * 0x1000 + \index * 8
  .dword (FAR_PPN << 10) | CODE_FLAGS
  .endm

  .macro CALL_VA va
  li t0, \va
  jalr ra, t0
  .endm

/* PAGE TABLES */
  .section .pagetables, "a"
  /* 1 GiB pages from VA 0x4000_0000 on */
  PTE 0, 1, 0x80101000, PTE_V
  PTE 0, 2, 0x80000000, GIGA_FLAGS
  PTE 0, 3, 0x80000000, NO_X_FLAGS
  PTE 0, 4, 0x80200000, CODE_FLAGS
  PTE 0, 6, 0x80000000, NO_A_FLAGS
  PTE 0, 7, 0x80000000, USER_FLAGS
  FAR_PTE 0, 8
  /* 2 MiB pages from VA 0x4000_0000 on */
  PTE 1, 0, 0x80102000, PTE_V
  PTE 1, 1, 0x80400000, NO_X_FLAGS
  PTE 1, 2, 0x80401000, CODE_FLAGS
  FAR_PTE 1, 4
  PTE 1, 5, 0x80400000, USER_FLAGS
  PTE 1, 6, 0x80400000, CODE_FLAGS
  PTE 1, 7, 0x80400000, NO_A_FLAGS
  /* 4 KiB pages from VA 0x4000_0000 on */
  PTE 2, 0, 0x80200000, CODE_FLAGS
  PTE 2, 1, 0x80200000, NO_X_FLAGS
  FAR_PTE 2, 3
  PTE 2, 4, 0x80200000, USER_FLAGS
  PTE 2, 5, 0x80200000, W_NO_R_FLAGS
  PTE 2, 6, 0x80200000, NO_A_FLAGS
  PTE 2, 7, 0x80102000, PTE_V
  .org 3 * 0x1000

/* MACHINE MODE */
  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  li t0, 1
  slli t0, t0, 61
  csrc MENVCFG, t0
  ENTER_S SATP_VALUE, s_entry
  li s2, 0
  mret

  .p2align 2
m_handler:
  csrr t1, mcause
  li t2, CAUSE_ECALL_S
  beq t1, t2, m_done
  csrr t2, mtval
  bne t2, t0, fail
  li t2, CAUSE_FETCH_PAGE
  beq t1, t2, 1f
  li t2, CAUSE_FETCH_ACCESS
  bne t1, t2, fail
1:
  addi s2, s2, 1
  csrw mepc, ra
  mret
m_done:
  csrw satp, zero
  sfence.vma
  li t0, ROUNDS * FAULTS_PER_ROUND
  bne s2, t0, fail
  li t0, ROUNDS * 2
  bne a4, t0, fail
  li t0, ROUNDS
  bne a5, t0, fail
  PASS_OR_FAIL

/* SUPERVISOR MODE */
  .p2align 5
s_entry:
  li s1, ROUNDS
  li a4, 0
  li a5, 0
s_loop:
  andi t0, s1, 1
  beqz t0, 1f
  sfence.vma
1:
  /* good pages */
  CALL_VA 0x40000000
  CALL_VA 0x40c00000
  la t0, giga_leaf
  jalr ra, t0
  /* 4 KiB */
  CALL_VA 0x40001000
  CALL_VA 0x40002000
  CALL_VA 0x40003000
  CALL_VA 0x40004000
  CALL_VA 0x40005000
  CALL_VA 0x40006000
  CALL_VA 0x40007000
  /* 2 MiB */
  CALL_VA 0x40200000
  CALL_VA 0x40400000
  CALL_VA 0x40600000
  CALL_VA 0x40800000
  CALL_VA 0x40a00000
  CALL_VA 0x40e00000
  /* 1 GiB */
  CALL_VA 0xc0000000
  CALL_VA 0x100000000
  CALL_VA 0x140000000
  CALL_VA 0x180000000
  CALL_VA 0x1c0000000
  CALL_VA 0x200000000
  /* above the Sv39 range */
  CALL_VA 0x8000000000
  /* second good 4 KiB call, after the faults */
  CALL_VA 0x40000000
  addi s1, s1, -1
  bnez s1, s_loop
  ecall

  .p2align 5
giga_leaf:
  ret

  .section .vpage0, "ax"
page_leaf:
  c.addi a4, 1
  ret

  .section .vmega, "ax"
mega_leaf:
  c.addi a5, 1
  ret
