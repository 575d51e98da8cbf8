#include "test.h"

#define ROUNDS 3000

static volatile uint32_t sink;

__attribute__((noinline)) static uint32_t step(uint32_t state, uint32_t x)
{
  switch (state) {
    case 0: return x + 1;
    case 1: return x ^ 0x1234;
    case 2: return x << 1;
    case 3: return x >> 1;
    case 4: return x * 3;
    case 5: return x - 17;
    case 6: return ~x;
    case 7: return x | 0x80;
    case 8: return x & 0xfff0;
    case 9: return x + (x >> 4);
    case 10: return x ^ (x << 7);
    case 11: return x + 0x9e37;
    default: return x;
  }
}

int main(void)
{
  uint32_t lfsr = 0xace1;
  uint32_t x = 5;
  for (int i = 0; i < ROUNDS; i++) {
    uint32_t bit = ((lfsr >> 0) ^ (lfsr >> 2) ^ (lfsr >> 3) ^ (lfsr >> 5)) & 1;
    lfsr = (lfsr >> 1) | (bit << 15);
    /* Mostly a repeating pattern, sometimes a random case */
    uint32_t state = (lfsr & 7) == 0 ? (lfsr >> 3) % 13 : (uint32_t)i % 12;
    x = step(state, x);
  }
  sink = x;
  return 0;
}
