#include "test.h"

/* A hot loop whose body is rewritten between passes, each rewrite followed by fence.i.
   The 32-bit site takes a new immediate, the 16-bit site in the called leaf a new
   c.addi immediate. Then cold sites, each on a new 64-byte line right behind its own
   store and fence.i, so that fetch has asked for the old line before the store commits.
   The sums check that every pass ran the new code. */
#define PASSES 16
#define INNER 40
#define ADDI_A1 0x00058593  /* addi a1, a1, 0 */
#define C_ADDI_A2 0x0609  /* c.addi a2, 2 with the immediate field cleared below */
#define C_IMM_MASK 0x107c
#define COLD_SITES 8
#define COLD_IMM 5

  /* addi s4, s4, COLD_IMM written over addi s4, s4, 0 */
  .macro COLD_SITE
  la t0, 1f
  li t1, 0x000a0a13 | (COLD_IMM << 20)
  sw t1, 0(t0)
  fence.i
  .p2align 6
  .option push
  .option norvc
1:
  addi s4, s4, 0
  .option pop
  .endm

  MAIN_ENTRY
  li s1, 1
  li a1, 0
  li a2, 0
  li s3, 0

pass:
  /* addi a1, a1, s1 */
  la t0, site_wide
  li t1, ADDI_A1
  slli t2, s1, 20
  or t1, t1, t2
  sw t1, 0(t0)

  /* c.addi a2, s1 (1 to 16; the 6-bit immediate is signed, so 16 fits) */
  la t0, site_short
  li t1, C_ADDI_A2
  li t2, ~C_IMM_MASK
  and t1, t1, t2
  andi t2, s1, 0x1f
  slli t2, t2, 2
  or t1, t1, t2
  sh t1, 0(t0)
  fence.i

  li a0, INNER
  .p2align 5
inner:
  .option push
  .option norvc
site_wide:
  addi a1, a1, 0
  .option pop
  add a3, a3, a1
  xor a4, a4, a3
  slli a5, a4, 2
  call leaf
  add s3, s3, a5
  addi a0, a0, -1
  bnez a0, inner

  addi s1, s1, 1
  li t0, PASSES
  ble s1, t0, pass

  li s4, 0
  .rept COLD_SITES
  COLD_SITE
  .endr

  /* sum of INNER * k for k = 1 .. PASSES, in both registers */
  li t0, INNER * PASSES * (PASSES + 1) / 2
  bne a1, t0, fail
  bne a2, t0, fail
  li t0, COLD_SITES * COLD_IMM
  bne s4, t0, fail
  MAIN_RETURN

  .p2align 5
leaf:
  add a6, a6, a4
site_short:
  c.addi a2, 2
  ret
