#include "test.h"

/* A jump from far away into the second half of a line that answers with a bus error
   here and that a locked PMP entry makes fault in QEMU, so the fetch is a demand miss
   with no prefetch of that line before it. Each round starts with fence.i. */
#define ROUNDS 20
#define CAUSE_FETCH_ACCESS 1
#define MSTATUS_MPP 0x1800
#define ERROR_LINE 0x80080000
#define ERROR_TARGET (ERROR_LINE + 0x20)
#define PMP_NAPOT_RWX 0x1f
#define PMP_LOCKED_RW 0x9b  /* L, NAPOT, R, W */
#define LINE_NAPOT ((ERROR_LINE >> 2) | 7)

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, m_handler
  csrw mtvec, t0

  /* entry 0 takes X away from the line, entry 1 keeps the rest open */
  li t0, -1
  csrw pmpaddr1, t0
  li t0, (PMP_NAPOT_RWX << 8) | PMP_NAPOT_RWX
  csrw pmpcfg0, t0
  li t0, LINE_NAPOT
  csrw pmpaddr0, t0
  li t0, (PMP_NAPOT_RWX << 8) | PMP_LOCKED_RW
  csrw pmpcfg0, t0

  li s1, ROUNDS
  li s2, 0

round:
  fence.i
  /* t1 rather than t0, which a jump would name as a return */
  li t1, ERROR_TARGET
  jr t1
back:
  addi s1, s1, -1
  bnez s1, round

  li t0, ROUNDS
  bne s2, t0, fail
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
fail:
  li a0, 1
  j test_fail

  .p2align 2
m_handler:
  csrr t0, mcause
  li t1, CAUSE_FETCH_ACCESS
  bne t0, t1, fail
  csrr t0, mtval
  li t1, ERROR_TARGET
  bne t0, t1, fail
  addi s2, s2, 1
  la t0, back
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  mret
