#include "test.h"

/* The first instruction after reset is a satp write, a serializing routine. Its window
   ends in a jump back to the boot address that the BTB does not hold yet, so
   pre-decode redirects with the head kept while the sequencer writes the routine, and
   the resume after the routine names the first block delivered after reset. The
   program has no start-up code, because the write must be the first instruction. */
#define PASSES 3

  .section .text.init
  .globl _start
_start:
  .option push
  .option norvc
  csrrw zero, satp, t0
  auipc t1, 0
  .option rvc
  c.addi t1, 10
  .option norvc
  jalr ra, 0(t1)
  .option rvc
  c.addi s0, 1
  c.li a3, PASSES
  .option norvc
  bgeu s0, a3, done
  jal zero, _start
  .option pop

  /* EXIT */
done:
  li t0, FINISHER_ADDR
  li t1, FINISHER_PASS
  sw t1, 0(t0)
1:
  j 1b
