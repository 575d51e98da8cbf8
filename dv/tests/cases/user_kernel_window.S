#include "test.h"
#include "paging.h"

/* S-mode code on a page with U clear runs a window until the micro-op cache holds it,
   then returns to U mode with the same ASID. The user code jumps into that window and
   must take an instruction page fault, which M mode counts before it starts the next
   round in S mode.

   VA 0x4000_0000  4 KiB  PA 0x8020_0000   S code, U clear
   VA 0x4000_1000  4 KiB  PA 0x8020_5000   U code, U set */

#define ROUNDS 20
#define WARM 30

#define KERNEL_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define USER_FLAGS (KERNEL_FLAGS | PTE_U)
#define ROOT_PA 0x80100000
#define ASID 5
#define SATP_VALUE ((8 << 60) | (ASID << 44) | (ROOT_PA >> 12))

#define SSTATUS_SPP 0x100
#define CAUSE_ECALL_S 9
#define CAUSE_FETCH_PAGE 12
#define KERNEL_WINDOW 0x40000040

/* PAGE TABLES */
  .section .pagetables, "a"
  PTE 0, 1, 0x80101000, PTE_V
  PTE 1, 0, 0x80102000, PTE_V
  PTE 2, 0, 0x80200000, KERNEL_FLAGS
  PTE 2, 1, 0x80205000, USER_FLAGS
  .org 3 * 0x1000

/* MACHINE MODE */
  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  li t0, SATP_VALUE
  csrw satp, t0
  sfence.vma
  li s1, ROUNDS
  li s2, 0
  li t0, 0x40000000
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  mret

  .p2align 2
m_handler:
  csrr t0, mcause
  li t1, CAUSE_FETCH_PAGE
  beq t0, t1, m_fault
  li t1, CAUSE_ECALL_S
  beq t0, t1, m_done
  li a0, 2
  j test_fail
m_fault:
  csrr t0, mtval
  li t1, KERNEL_WINDOW
  bne t0, t1, m_bad
  addi s2, s2, 1
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, 0x40000000
  csrw mepc, t0
  mret
m_bad:
  li a0, 3
  j test_fail
m_done:
  li t0, ROUNDS
  bne s2, t0, m_bad
  csrw satp, zero
  sfence.vma
  li a0, 0
  j test_pass

/* SUPERVISOR PAGE */
  .section .vpage0, "ax"
s_entry:
  addi s1, s1, -1
  bltz s1, s_finish
  li s3, WARM
1:
  jal ra, kernel_window
  addi s3, s3, -1
  bnez s3, 1b
  li t0, SSTATUS_SPP
  csrc sstatus, t0
  li t0, 0x40001000
  csrw sepc, t0
  sret
s_finish:
  ecall

  .org 0x40
kernel_window:
  addi a1, a1, 1
  addi a2, a2, 2
  add a3, a3, a1
  xor a4, a4, a3
  addi a5, a5, 5
  ret

/* USER PAGE */
  .section .vpage1, "ax"
u_entry:
  addi a6, a6, 1
  li t0, KERNEL_WINDOW
  jalr ra, 0(t0)
  /* not reached */
  j u_entry
