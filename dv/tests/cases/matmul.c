// Integer kernel: 24x24 matrix multiply of 32-bit integers with 64-bit accumulation, checked
// against the product of the transposed operands (C^T = B^T A^T) computed separately.
#include <stdint.h>

#include "wh_perf.h"

#define N 24

static int32_t a[N][N];
static int32_t b[N][N];
static int64_t c[N][N];
static int64_t ct[N][N];

int main(void) {
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      a[i][j] = (i * 37 + j * 11) % 101 - 50;
      b[i][j] = (i * 13 - j * 29) % 97;
    }
  }
  perf_begin();
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      int64_t acc = 0;
      for (int k = 0; k < N; k++) acc += (int64_t)a[i][k] * b[k][j];
      c[i][j] = acc;
    }
  }
  perf_end(N * N * N);
  for (int j = 0; j < N; j++) {
    for (int i = 0; i < N; i++) {
      int64_t acc = 0;
      for (int k = 0; k < N; k++) acc += (int64_t)b[k][j] * a[i][k];
      ct[j][i] = acc;
    }
  }
  for (int i = 0; i < N; i++) {
    for (int j = 0; j < N; j++) {
      if (c[i][j] != ct[j][i]) return 1;
    }
  }
  return 0;
}
