#include "test.h"
#include "paging.h"

/* Sv39 in S mode. A loop calls a leaf on each of 40 consecutive 4 KiB pages, 20 rounds
   with no sfence.vma. Together with the 1 GiB page of the loop itself that is 41 pages,
   which fit the 48-entry ITLB. Each page has a physical page of its own, because QEMU
   shares one translation among the virtual addresses of a physical page, and the trace
   needs one for each. */
#define ROUNDS 20
#ifndef PAGES
#define PAGES 40
#endif

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define GIGA_FLAGS (CODE_FLAGS | PTE_W | PTE_D)
#define ROOT_PA 0x80100000
#define SATP_VALUE ((8 << 60) | (ROOT_PA >> 12))
#define LEAF_PA 0x80200000
#define LEAF_VA 0x40000000

#define CAUSE_ECALL_S 9

/* PAGE TABLES */
  .section .pagetables, "a"
  PTE 0, 1, 0x80101000, PTE_V
  PTE 0, 2, 0x80000000, GIGA_FLAGS
  PTE 1, 0, 0x80102000, PTE_V
  .org 2 * 0x1000
  .set page, 0
  .rept PAGES
  .dword (((LEAF_PA >> 12) + page) << 10) | CODE_FLAGS
  .set page, page + 1
  .endr
  .org 3 * 0x1000

/* MACHINE MODE */
  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  ENTER_S SATP_VALUE, s_entry
  mret

  .p2align 2
m_handler:
  csrr t1, mcause
  li t2, CAUSE_ECALL_S
  bne t1, t2, fail
  csrw satp, zero
  sfence.vma
  li t0, ROUNDS * PAGES
  bne a4, t0, fail
  PASS_OR_FAIL

/* SUPERVISOR MODE */
  .p2align 5
s_entry:
  li s1, ROUNDS
  li a4, 0
  li s3, 0x1000
s_round:
  li s2, PAGES
  li t0, LEAF_VA
s_page:
  jalr ra, t0
  add t0, t0, s3
  addi s2, s2, -1
  bnez s2, s_page
  addi s1, s1, -1
  bnez s1, s_round
  ecall

  .section .vpage0, "ax"
  .rept PAGES
  .p2align 12
  c.addi a4, 1
  ret
  .endr
