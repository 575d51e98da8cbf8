#ifndef CFE_TEST_H
#define CFE_TEST_H

#define FINISHER_ADDR 0x100000
#define FINISHER_PASS 0x5555
#define FINISHER_FAIL 0x3333

#ifndef __ASSEMBLER__

#include <stdint.h>

void test_fail(unsigned long code) __attribute__((noreturn));

#define CHECK(cond, code) \
  do { \
    if (!(cond)) test_fail(code); \
  } while (0)

#else

/* Entry of main, with the return address kept on the stack */
.macro MAIN_ENTRY
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
.endm

/* Return from main, and the exit that a failed check branches to */
.macro MAIN_RETURN
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret
fail:
  li a0, 1
  j test_fail
.endm

/* Pass from M mode, and the exit that a failed check branches to */
.macro PASS_OR_FAIL
  li a0, 0
  j test_pass
fail:
  li a0, 1
  j test_fail
.endm

/* One xorshift step of a 64-bit random state */
.macro XORSHIFT state, tmp
  slli \tmp, \state, 13
  xor \state, \state, \tmp
  srli \tmp, \state, 7
  xor \state, \state, \tmp
  slli \tmp, \state, 17
  xor \state, \state, \tmp
.endm

#endif

#endif
