#include "test.h"
#include "paging.h"

/* Sv39 in S mode, instructions at the ends of 2 MiB pages. A 32-bit instruction crosses
   from one 2 MiB page into the next, a 16-bit instruction ends a 2 MiB page and the
   next page follows, and a 32-bit instruction crosses into an invalid 2 MiB range.
   Before each crossing the next page is dropped from the TLB, so the second half
   misses while the first half hits.

   VA 0x4020_0000  2 MiB  PA 0x8040_0000
   VA 0x4040_0000  2 MiB  PA 0x8060_0000
   VA 0x4060_0000  2 MiB  PA 0x8080_0000
   VA 0x4080_0000  invalid */
#define ROUNDS 30

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define GIGA_FLAGS (CODE_FLAGS | PTE_W | PTE_D)
#define ROOT_PA 0x80100000
#define SATP_VALUE ((8 << 60) | (ROOT_PA >> 12))

#define CAUSE_ECALL_S 9
#define CAUSE_FETCH_PAGE 12
#define FAULT_VA 0x40800000

/* add a3, a3, a1, written as two halfwords so that it can cross a page */
#define SPLIT_LO 0x86b3
#define SPLIT_HI 0x00b6

  .macro FILL count
  .rept \count
  c.addi a1, 1
  .endr
  .endm

  .macro CALL_VA va
  li t0, \va
  jalr ra, t0
  .endm

  .macro FLUSH_PAGE va
  li a0, \va
  sfence.vma a0, zero
  .endm

/* PAGE TABLES */
  .section .pagetables, "a"
  PTE 0, 1, 0x80101000, PTE_V
  PTE 0, 2, 0x80000000, GIGA_FLAGS
  PTE 1, 1, 0x80400000, CODE_FLAGS
  PTE 1, 2, 0x80600000, CODE_FLAGS
  PTE 1, 3, 0x80800000, CODE_FLAGS
  .org 2 * 0x1000

/* MACHINE MODE */
  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  ENTER_S SATP_VALUE, s_entry
  li s2, 0
  mret

  .p2align 2
m_handler:
  csrr t1, mcause
  li t2, CAUSE_ECALL_S
  beq t1, t2, m_done
  li t2, CAUSE_FETCH_PAGE
  bne t1, t2, fail
  csrr t2, mtval
  li t1, FAULT_VA
  bne t2, t1, fail
  addi s2, s2, 1
  csrw mepc, ra
  mret
m_done:
  csrw satp, zero
  sfence.vma
  li t0, ROUNDS
  bne s2, t0, fail
  li t0, ROUNDS * 2
  bne a2, t0, fail
  PASS_OR_FAIL

/* SUPERVISOR MODE */
  .p2align 5
s_entry:
  li s1, ROUNDS
  li a2, 0
s_loop:
  FLUSH_PAGE 0x40400000
  CALL_VA 0x403ffff0
  FLUSH_PAGE 0x40600000
  CALL_VA 0x405ffff0
  CALL_VA 0x407ffff0
  addi s1, s1, -1
  bnez s1, s_loop
  ecall

/* PAGE ENDS AND STARTS */
  .section .mega_end_a, "ax"
  FILL 7
  .2byte SPLIT_LO

  .section .mega_start_b, "ax"
  .2byte SPLIT_HI
  c.addi a1, 1
  ret

  .section .mega_end_b, "ax"
  FILL 7
  c.addi a2, 1

  .section .mega_start_c, "ax"
  c.addi a2, 1
  ret

  .section .mega_end_c, "ax"
  FILL 7
  .2byte SPLIT_LO
