#include "test.h"

/* Compressed branches and jumps at every position of a 32-byte window, beside 32-bit
   branches and straddlers. Each outcome pattern runs long enough to be learned and
   then changes. */
#ifndef ITERATIONS
#define ITERATIONS 64
#endif
#define PHASES 10

  .option norelax

  .macro W body:vararg
  .option push
  .option norvc
  \body
  .option pop
  .endm

  .section .rodata
  .p2align 3
patterns:
  .dword 0xaaaaaaaaaaaaaaaa
  .dword 0xffffffffffffffff
  .dword 0x0000000000000000
  .dword 0xcccccccccccccccc
  .dword 0x9249249249249249
  .dword 0xf0f0f0f0f0f0f0f0
  .dword 0x6db6db6db6db6db6
  .dword 0x3c5a96e1d27b4f08
  .dword 0x5555555555555555
  .dword 0xeeeeeeeeeeeeeeee

  MAIN_ENTRY
  la s2, patterns
  li s3, PHASES
  la t3, leaf_short
  la t4, leaf_long
  li t0, 0
  li t1, 0

phase:
  ld s4, 0(s2)
  li s5, ITERATIONS

  /* Flags of this iteration, one pattern bit each */
iteration:
  andi a0, s4, 1
  andi a1, s4, 2
  andi a2, s4, 4
  andi a3, s4, 8
  andi a4, s4, 16
  andi a5, s4, 32
  andi s0, s4, 64
  andi t5, s4, 128
  la t2, g_entry_a
  beqz t5, 1f
  la t2, g_entry_b
1:
  j win_a

  /* Three compressed branches in a row, a fourth near the end */
  .p2align 5
win_a:
  c.beqz a0, 1f
  c.addi t0, 1
1:
  c.bnez a1, 2f
  c.addi t0, 1
2:
  c.beqz a2, 3f
  c.addi t0, 1
3:
  c.addi t1, 1
  c.addi t1, 1
  W add t1, t1, t0
  W add t1, t1, t0
  c.bnez a3, 4f
  c.addi t0, 1
4:
  c.addi t0, 1
  c.addi t0, 1

  /* 32-bit and compressed branches side by side, the last halfword a branch */
win_b:
  W beq a3, zero, 1f
  W addi t1, t1, 3
1:
  c.beqz a4, 2f
  c.addi t0, 1
2:
  W bne a5, zero, 3f
  W addi t1, t1, 5
3:
  W add t1, t1, t0
  W xor t1, t1, t0
  c.addi t0, 1
  c.bnez s0, c_second

  /* Two branches in front of a straddler */
win_c:
  c.addi t0, 1
c_second:
  c.beqz a0, 1f
  W addi t1, t1, 7
1:
  c.addi t0, 1
  W add t1, t1, t0
  W add t1, t1, t0
  W xor t1, t1, t0
  W add t1, t1, t0
  c.beqz a1, d_after_straddler
  c.bnez a2, d_third
  W addi t1, t1, 9

  /* Three compressed branches, a jump, and a 32-bit branch across the window end */
d_after_straddler:
  c.addi t0, 1
  c.addi t0, 1
d_third:
  c.bnez a3, 1f
  W addi t1, t1, 1
1:
  c.beqz a4, 2f
  c.addi t0, 1
2:
  c.bnez a5, 3f
  c.addi t0, 1
3:
  c.j 4f
  W add t1, t1, t1
4:
  c.addi t0, 1
  c.addi t0, 1
  W beq s0, zero, e_skip

  /* Jumps behind a straddling branch, at the window start, middle and end */
  c.beqz a0, e_skip
  c.j e_jump
e_skip:
  c.bnez a1, e_call
  c.j f_middle
  c.addi t0, 1
  c.addi t0, 1
  c.addi t0, 1
e_jump:
  c.addi t0, 1
  c.j f_third
e_call:
  c.addi t0, 1
  c.jalr t3
  c.beqz a2, 5f
  c.addi t0, 1
  c.addi t0, 1
5:
  c.j win_f

  /* Calls and an indirect jump through registers */
win_f:
  c.addi t0, 1
  c.addi t0, 1
f_third:
  c.bnez a3, f_middle
  c.jalr t4
  c.addi t0, 1
f_middle:
  c.addi t1, 1
  c.beqz a4, 1f
  c.addi t0, 1
1:
  c.jr t2
  .rept 7
  c.addi t0, 1
  .endr

  /* Entered at the start or the middle, a compressed loop, a call at the end */
g_entry_a:
  c.beqz a5, 1f
  c.addi t0, 1
1:
  c.addi t1, 1
  W add t1, t1, t0
  W xor t1, t1, t0
g_entry_b:
  c.bnez a0, 2f
  c.addi t0, 1
2:
  c.beqz a1, 3f
  c.addi t0, 1
3:
  c.li s1, 3
4:
  c.addi s1, -1
  c.addi t1, 1
  c.bnez s1, 4b
  c.jalr t3

  /* Next pattern step and the back edge */
win_h:
  c.beqz a2, 1f
  c.addi t0, 1
1:
  c.bnez a3, 2f
  c.addi t0, 1
2:
  W srli t5, s4, 1
  W slli t6, s4, 63
  W or s4, t5, t6
  W addi s5, s5, -1
  W bnez s5, iteration
  c.j phase_end
  c.addi t0, 1

  .p2align 5
leaf_short:
  c.addi t1, 1
  c.jr ra

  .p2align 5
leaf_long:
  .rept 7
  W add t1, t1, t0
  .endr
  c.addi t1, 1
  c.jr ra

phase_end:
  addi s2, s2, 8
  addi s3, s3, -1
  bnez s3, phase
  MAIN_RETURN
