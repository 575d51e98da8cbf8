#include "test.h"
#include "window_chain.inc"

/* 64 windows of one and two micro-ops in turn */
#define PASSES 200

  .macro ONE_TWO pad
  ONE_UOP \pad
  TWO_UOPS \pad
  .endm

  MAIN_ENTRY
  li t0, 0
  li s1, PASSES
  j chain
  .p2align 5
chain:
  PADS_A ONE_TWO
  PASS_END chain

  li t2, PASSES * 32
  bne t0, t2, fail
  MAIN_RETURN
