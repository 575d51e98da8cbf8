#include "test.h"

#define WORDS 64
#define ROUNDS 500

static uint64_t data[WORDS];

static inline uint64_t mix(uint64_t x, uint64_t y)
{
  x ^= y + 0x9e3779b97f4a7c15ull + (x << 6) + (x >> 2);
  x = (x << 13) | (x >> 51);
  return x * 5 + 0x52dce729;
}

int main(void)
{
  uint64_t seed = 0x243f6a8885a308d3ull;
  for (int i = 0; i < WORDS; i++) {
    seed = mix(seed, i);
    data[i] = seed;
  }

  uint64_t acc = 0;
  for (int round = 0; round < ROUNDS; round++) {
#pragma GCC unroll 16
    for (int i = 0; i < 16; i++) {
      uint64_t a = data[(round + i) & (WORDS - 1)];
      acc = mix(acc, a);
      acc ^= acc >> 7;
    }
  }

  CHECK(acc != 0, 1);
  return 0;
}
