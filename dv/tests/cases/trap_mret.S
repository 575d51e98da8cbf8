#include "test.h"

/* ecall from M, S and U, illegal instructions, ebreak, mret and sret. U-mode ecalls are
   delegated to S. a7 tells the handlers what to do: 0 return, 1 enter U, 2 back to M. */
#define ROUNDS 300

#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define MSTATUS_SPP 0x100
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9

  MAIN_ENTRY
  la t0, m_handler
  csrw mtvec, t0
  la t0, s_handler
  csrw stvec, t0
  li t0, 1 << CAUSE_ECALL_U
  csrw medeleg, t0

  li s1, ROUNDS
round:
  li a7, 0
  ecall

  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_code
  csrw mepc, t0
  mret

back_in_m:
  addi s1, s1, -1
  bnez s1, round
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

s_code:
  li a7, 0
  ecall
  .word 0
  ebreak
  c.ebreak
  li a7, 1
  ecall

  .p2align 2
u_code:
  li a7, 0
  ecall
  addi s2, s2, 1
  li a7, 2
  ecall
  /* not reached */
  j u_code

/* M handler: step over the trapping instruction, or switch mode as a7 asks */
  .p2align 2
m_handler:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, m_step
  li t1, 1
  beq a7, t1, m_to_u
  li t1, 2
  beq a7, t1, m_to_m
m_step:
  csrr t0, mepc
  lhu t1, 0(t0)
  andi t1, t1, 3
  li t2, 3
  addi t0, t0, 2
  bne t1, t2, 1f
  addi t0, t0, 2
1:
  csrw mepc, t0
  mret

m_to_u:
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_code
  csrw mepc, t0
  mret

m_to_m:
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  la t0, back_in_m
  csrw mepc, t0
  mret

/* S handler: U ecalls only. a7 = 2 is passed up to M. */
  .p2align 2
s_handler:
  li t1, 2
  beq a7, t1, 1f
  csrr t0, sepc
  addi t0, t0, 4
  csrw sepc, t0
  sret
1:
  ecall
