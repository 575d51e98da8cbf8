#include "test.h"
#include "paging.h"

/* A 1 GiB leaf maps VA 0x4000_0000 to a physical page beyond the 48-bit physical
   address, so the walk that a jump there starts ends in an access fault (no memory
   answers there in QEMU). The rest of the code runs in S mode through a 1 GiB identity
   page. Odd rounds flush the TLB first, so the walk repeats. */
#define ROUNDS 30

#define CODE_FLAGS (PTE_V | PTE_R | PTE_X | PTE_A)
#define GIGA_FLAGS (CODE_FLAGS | PTE_W | PTE_D)
#define ROOT_PA 0x80100000
#define SATP_VALUE ((8 << 60) | (ROOT_PA >> 12))
#define FAR_PPN (1 << 43)

#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ECALL_S 9
#define FAULT_VA 0x40000000

  .section .pagetables, "a"
  .org 1 * 8
  .dword (FAR_PPN << 10) | CODE_FLAGS
  PTE 0, 2, 0x80000000, GIGA_FLAGS
  .org 0x1000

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
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  beq t0, t1, m_done
  li t1, CAUSE_FETCH_ACCESS
  bne t0, t1, fail
  csrr t0, mtval
  li t1, FAULT_VA
  bne t0, t1, fail
  addi s2, s2, 1
  la t0, s_back
  csrw mepc, t0
  mret
m_done:
  csrw satp, zero
  sfence.vma
  li t0, ROUNDS
  bne s2, t0, fail
  PASS_OR_FAIL

  /* S MODE */
  .p2align 5
s_entry:
  li s1, ROUNDS
s_loop:
  andi t0, s1, 1
  beqz t0, 1f
  sfence.vma
1:
  li t0, FAULT_VA
  jr t0
s_back:
  addi s1, s1, -1
  bnez s1, s_loop
  ecall
