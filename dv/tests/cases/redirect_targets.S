#include "test.h"

#define CALLS 3600
#define WARM_CALLS 144
#define SEED 0x9e3779b97f4a7c15

  .bss
  .p2align 6
buffer:
  .skip 64

  /* TARGET BODIES */
  .macro plain_body
  add a3, a3, a0
  ret
  .endm

  .macro ucode_body
  vmv2r.v v2, v4
  ret
  .endm

  /* The testbench patches this routine */
  .macro patched_body
  vl1re8.v v1, (a1)
  ret
  .endm

  .macro straddler_body
  .option push
  .option norvc
  add a3, a3, a0
  .option pop
  ret
  .endm

  .macro nops count
  .rept \count
  c.nop
  .endr
  .endm

  /* Hot target in a window of its own, after lead halfwords */
  .macro hot kind, index, lead
  .p2align 5
  nops \lead
hot_\kind\()_\index:
  \kind\()_body
  .endm

  MAIN_ENTRY
  la a1, buffer
  li a0, 1
  li a3, 0
  vsetivli t0, 4, e32, m1, ta, ma

  /* Warm pass over every target in order */
  la s1, warm_table
  li s2, WARM_CALLS
1:
  ld t0, 0(s1)
  jalr ra, 0(t0)
  addi s1, s1, 8
  addi s2, s2, -1
  bnez s2, 1b

  /* Random calls, xorshift64 without branches */
  li s0, SEED
  la s1, call_table
  li s2, CALLS
2:
  XORSHIFT s0, t1
  srli t1, s0, 24
  andi t1, t1, 255
  slli t1, t1, 3
  add t1, s1, t1
  ld t0, 0(t1)
  jalr ra, 0(t0)
  addi s2, s2, -1
  bnez s2, 2b

  MAIN_RETURN

  /* HOT TARGETS */
  hot plain, 0, 0
  hot plain, 1, 1
  hot plain, 2, 3
  hot plain, 3, 6
  hot ucode, 0, 0
  hot ucode, 1, 1
  hot ucode, 2, 4
  hot ucode, 3, 7
  hot patched, 0, 0
  hot patched, 1, 2
  hot patched, 2, 5
  hot patched, 3, 9
  /* The first two straddlers stay in their line, the last two cross into the next */
  .p2align 6
  hot straddler, 0, 15
  .p2align 6
  hot straddler, 1, 15
  .p2align 6
  nops 16
  hot straddler, 2, 15
  .p2align 6
  nops 16
  hot straddler, 3, 15

  /* COLD TARGETS */
  /* Each kind's 32 targets share one micro-op cache set of 8 ways and fill the 4 ways
     of 8 instruction cache sets exactly. They are placed with .org, so nothing in the
     section may relax. */
  .section .text.cold, "ax", @progbits
  .option push
  .option norelax
  .p2align 16
cold_targets:
  .irp index, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .org cold_targets + \index * 0x800 + 0x500
cold_plain_\index:
  plain_body
  .org cold_targets + \index * 0x800 + 0x580
cold_ucode_\index:
  ucode_body
  .org cold_targets + \index * 0x800 + 0x600
cold_patched_\index:
  patched_body
  .org cold_targets + \index * 0x800 + 0x720
  nops 15
cold_straddler_\index:
  straddler_body
  .endr
  .option pop

  /* CALL TABLES */
  .section .rodata
  .p2align 3
warm_table:
  .irp index, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .dword cold_plain_\index, cold_ucode_\index, cold_patched_\index, cold_straddler_\index
  .endr
  .irp index, 0, 1, 2, 3
  .dword hot_plain_\index, hot_ucode_\index, hot_patched_\index, hot_straddler_\index
  .endr

  /* Half of the entries of every kind name a cold target */
call_table:
  .irp index, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .dword cold_plain_\index, cold_ucode_\index, cold_patched_\index, cold_straddler_\index
  .endr
  .rept 8
  .irp index, 0, 1, 2, 3
  .dword hot_plain_\index, hot_ucode_\index, hot_patched_\index, hot_straddler_\index
  .endr
  .endr
