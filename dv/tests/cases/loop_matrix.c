#include "test.h"

#define N 12
#define REPEATS 90

static int32_t a[N][N];
static int32_t b[N][N];
static int32_t c[N][N];

static void multiply(void)
{
  for (int i = 0; i < N; i++) {
#pragma GCC unroll 4
    for (int j = 0; j < N; j++) {
      int32_t sum = 0;
#pragma GCC unroll 12
      for (int k = 0; k < N; k++) sum += a[i][k] * b[k][j];
      c[i][j] = sum;
    }
  }
}

int main(void)
{
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = i + 2 * j;
      b[i][j] = (i == j) ? 1 : 0;
    }
  }

  for (int r = 0; r < REPEATS; r++) multiply();

  /* b is the identity, so c equals a */
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) CHECK(c[i][j] == a[i][j], 1);
  }
  return 0;
}
