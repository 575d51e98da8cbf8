#include "test.h"

#define NOINLINE __attribute__((noinline))
#define DEPTH 40
#define ROUNDS 12

static volatile uint32_t sink;
static uint32_t lfsr = 0x1d872b41;

NOINLINE static uint32_t random_bit(void)
{
  lfsr = (lfsr >> 1) ^ (-(lfsr & 1) & 0x80200003u);
  return lfsr & 1;
}

NOINLINE static uint32_t odd_leaf(uint32_t x) { return x * 5 + 1; }
NOINLINE static uint32_t even_leaf(uint32_t x) { return x ^ 0xa5a5; }

/* Recursion past the 32 return-stack entries. On the way back up, each frame takes a
   data-dependent branch and calls one of two leaves, so mispredicts nest inside the
   returns that the wrapped stack already gets wrong. */
NOINLINE static uint32_t descend(uint32_t depth, uint32_t x)
{
  if (depth == 0) return x;
  uint32_t below = descend(depth - 1, x + depth);
  if (random_bit()) below = odd_leaf(below);
  else below = even_leaf(below);
  if (random_bit()) below += descend(depth & 3, below);
  return below;
}

int main(void)
{
  uint32_t x = 0;
  for (int r = 0; r < ROUNDS; r++) x += descend(DEPTH + (r & 7), x);
  sink = x;
  return 0;
}
