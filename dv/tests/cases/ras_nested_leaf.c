#include "test.h"

/* One function a window, so no window holds more than the two branches the BTB keeps */
#define NOINLINE __attribute__((noinline, aligned(32)))
#define ROUNDS 60
#define LEAF_CALLS 40

static volatile uint32_t sink;

NOINLINE static uint32_t leaf(uint32_t x) { return x * 3 + 1; }

/* Three frames deep, a leaf is called LEAF_CALLS times. Every return to the callers must
   still be on the return stack when the inner loop ends. */
NOINLINE static uint32_t inner(uint32_t x)
{
  for (int i = 0; i < LEAF_CALLS; i++) x = leaf(x + i);
  return x;
}

NOINLINE static uint32_t middle(uint32_t x) { return inner(x ^ 0x55) + 7; }

NOINLINE static uint32_t outer(uint32_t x) { return middle(x + 1) ^ 0x3c3c; }

NOINLINE int main(void)
{
  uint32_t x = 1;
  for (int r = 0; r < ROUNDS; r++) x = outer(x + r);
  sink = x;
  return 0;
}
