#include "test.h"
#include "window_chain.inc"

/* 64 windows of one micro-op each, 16-bit and 32-bit jumps in turn by half */
#define PASSES 200

  MAIN_ENTRY
  li s1, PASSES
  j chain
  .p2align 5
chain:
  PADS_A ONE_UOP
  PADS_B ONE_WIDE
  PASS_END chain
  MAIN_RETURN
