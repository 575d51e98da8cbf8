#include "test.h"

#define NOINLINE __attribute__((noinline))
#define ROUNDS 1500

static volatile uint32_t sink;

NOINLINE static uint32_t leaf_add(uint32_t x) { return x + 7; }
NOINLINE static uint32_t leaf_mix(uint32_t x) { return (x << 3) ^ (x >> 5); }
NOINLINE static uint32_t leaf_odd(uint32_t x) { return (x & 1) ? x * 3 + 1 : x >> 1; }

NOINLINE static uint32_t level2(uint32_t x)
{
  return leaf_add(x) + leaf_mix(x);
}

NOINLINE static uint32_t level1(uint32_t x)
{
  uint32_t y = level2(x);
  return leaf_odd(y) + level2(y ^ 0x55);
}

typedef uint32_t (*op_t)(uint32_t);
static op_t const ops[4] = {leaf_add, leaf_mix, leaf_odd, level2};

NOINLINE static uint32_t dispatch(uint32_t x, uint32_t which)
{
  return ops[which & 3](x);
}

int main(void)
{
  uint32_t x = 1;
  for (int i = 0; i < ROUNDS; i++) {
    x = level1(x);
    x += dispatch(x, i);
    x += leaf_add(x);
  }
  sink = x;
  return 0;
}
