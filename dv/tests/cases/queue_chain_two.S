#include "test.h"
#include "window_chain.inc"

/* 64 windows of two micro-ops each */
#define PASSES 200

  MAIN_ENTRY
  li t0, 0
  li s1, PASSES
  j chain
  .p2align 5
chain:
  PADS_A TWO_UOPS
  PADS_B TWO_WIDE
  PASS_END chain

  li t2, PASSES * 64
  bne t0, t2, fail
  MAIN_RETURN
