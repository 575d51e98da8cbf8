#include "test.h"

  .section .text.init
  .globl _start
_start:
  /* S and U code needs a PMP entry, and QEMU starts with none */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  la t0, trap_unexpected
  csrw mtvec, t0

  /* FS and VS to Initial */
  li t0, (1 << 13) | (1 << 9)
  csrs mstatus, t0

  la sp, __stack_top

  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main
  bnez a0, test_fail

  .globl test_pass
test_pass:
  li t0, FINISHER_ADDR
  li t1, FINISHER_PASS
  sw t1, 0(t0)
1:
  j 1b

/* The exit status is the low byte of the code, so bit 7 keeps it nonzero */
  .globl test_fail
test_fail:
  andi a0, a0, 0x7f
  ori a0, a0, 0x80
  slli a0, a0, 16
  li t1, FINISHER_FAIL
  or a0, a0, t1
  li t0, FINISHER_ADDR
  sw a0, 0(t0)
1:
  j 1b

  .align 2
trap_unexpected:
  csrr a0, mcause
  j test_fail
