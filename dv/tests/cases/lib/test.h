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

#endif

#endif
