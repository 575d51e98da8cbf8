#include "test.h"
#include "paging.h"

/* Sv39 code on three 4 KiB pages and a 2 MiB page, run from S mode after each of the
   selective sfence.vma forms that M mode issues between the runs. Both address spaces
   map the same pages, and page G is global in both.

   VA 0x4000_0000  4 KiB  PA 0x8020_0000   page A
   VA 0x4000_1000  4 KiB  PA 0x8020_5000   page B
   VA 0x4000_2000  4 KiB  PA 0x8020_7000   page G, global
   VA 0x4020_0000  2 MiB  PA 0x8040_0000   page S

   Phase  fence after the run            pages that must walk in the next run
   1      sfence.vma A, zero             A
   2      sfence.vma zero, ASID 1        A, B, S
   3      sfence.vma B, ASID 1           B
   4      sfence.vma G, ASID 1           none, G is global
   5      sfence.vma S + 0x1000, zero    S
   6      satp to ASID 2, no fence       A, B, S under ASID 2
   7      sfence.vma G, zero             G
   8      sfence.vma zero, ASID 1        none, ASID 2 runs
   9      sfence.vma zero, ASID 2        A, B, S
   then satp back to ASID 1 and a full fence for the next round */

#define ROUNDS 4
#define INNER 20
#define PHASES 9

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define ROOT1_PA 0x80100000
#define ROOT2_PA 0x80103000
#define SATP1 ((8 << 60) | (1 << 44) | (ROOT1_PA >> 12))
#define SATP2 ((8 << 60) | (2 << 44) | (ROOT2_PA >> 12))

#define VA_A 0x40000000
#define VA_B 0x40001000
#define VA_G 0x40002000
#define VA_S 0x40200000

#define CAUSE_ECALL_S 9

  .macro SPIN
  li s3, INNER
1:
  addi a1, a1, 1
  addi a2, a2, 2
  addi s3, s3, -1
  bnez s3, 1b
  .endm

/* PAGE TABLES */
  .section .pagetables, "a"
  PTE 0, 1, 0x80101000, PTE_V
  PTE 1, 0, 0x80102000, PTE_V
  PTE 1, 1, 0x80400000, CODE_FLAGS
  PTE 2, 0, 0x80200000, CODE_FLAGS
  PTE 2, 1, 0x80205000, CODE_FLAGS
  PTE 2, 2, 0x80207000, CODE_FLAGS | PTE_G
  PTE 3, 1, 0x80104000, PTE_V
  PTE 4, 0, 0x80105000, PTE_V
  PTE 4, 1, 0x80400000, CODE_FLAGS
  PTE 5, 0, 0x80200000, CODE_FLAGS
  PTE 5, 1, 0x80205000, CODE_FLAGS
  PTE 5, 2, 0x80207000, CODE_FLAGS | PTE_G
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
  li t0, SATP1
  csrw satp, t0
  sfence.vma
  j m_enter

  .p2align 2
m_handler:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, m_bad
  addi s2, s2, 1
  li t0, VA_A
  li t1, VA_B
  li t2, VA_G
  li t3, VA_S + 0x1000
  li t4, 1
  li t5, 2
  li t6, 1
  beq s2, t6, phase1
  li t6, 2
  beq s2, t6, phase2
  li t6, 3
  beq s2, t6, phase3
  li t6, 4
  beq s2, t6, phase4
  li t6, 5
  beq s2, t6, phase5
  li t6, 6
  beq s2, t6, phase6
  li t6, 7
  beq s2, t6, phase7
  li t6, 8
  beq s2, t6, phase8
  li t6, 9
  beq s2, t6, phase9
  j round_end
phase1:
  sfence.vma t0, zero
  j m_enter
phase2:
  sfence.vma zero, t4
  j m_enter
phase3:
  sfence.vma t1, t4
  j m_enter
phase4:
  sfence.vma t2, t4
  j m_enter
phase5:
  sfence.vma t3, zero
  j m_enter
phase6:
  li t6, SATP2
  csrw satp, t6
  j m_enter
phase7:
  sfence.vma t2, zero
  j m_enter
phase8:
  sfence.vma zero, t4
  j m_enter
phase9:
  sfence.vma zero, t5
  j m_enter
round_end:
  li s2, 0
  addi s1, s1, -1
  beqz s1, m_done
  li t6, SATP1
  csrw satp, t6
  sfence.vma
m_enter:
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, VA_A
  csrw mepc, t0
  mret
m_bad:
  li a0, 2
  j test_fail
m_done:
  csrw satp, zero
  sfence.vma
  /* every run passed the four pages */
  li t0, ROUNDS * (PHASES + 1) * INNER * 4
  bne a1, t0, m_bad
  li a0, 0
  j test_pass

/* PAGE A */
  .section .vpage0, "ax"
page_a:
  SPIN
  j page_b

/* PAGE B */
  .section .vpage1, "ax"
page_b:
  SPIN
  j page_g

/* PAGE G */
  .section .vpage2, "ax"
page_g:
  SPIN
  la t0, page_s
  jr t0

/* PAGE S */
  .section .vmega, "ax"
page_s:
  SPIN
  ecall
