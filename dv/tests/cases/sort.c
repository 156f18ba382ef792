// Integer kernel: insertion sort and then quicksort of pseudo-random 64-bit keys (data in
// the L1). Checks the result is ordered and is a permutation (sum and xor of the keys).
#include <stdint.h>

#include "wh_perf.h"

#define N 256

static int64_t keys[N];

static uint64_t lcg(uint64_t *s) {
  *s = *s * 6364136223846793005ull + 1442695040888963407ull;
  return *s >> 11;
}

static void quicksort(int64_t *a, int lo, int hi) {
  while (lo < hi) {
    int64_t pivot = a[(lo + hi) / 2];
    int i = lo;
    int j = hi;
    while (i <= j) {
      while (a[i] < pivot) i++;
      while (a[j] > pivot) j--;
      if (i <= j) {
        int64_t t = a[i];
        a[i] = a[j];
        a[j] = t;
        i++;
        j--;
      }
    }
    if (j - lo < hi - i) {
      quicksort(a, lo, j);
      lo = i;
    } else {
      quicksort(a, i, hi);
      hi = j;
    }
  }
}

static void insertion_sort(int64_t *a, int n) {
  for (int i = 1; i < n; i++) {
    int64_t v = a[i];
    int j = i - 1;
    while (j >= 0 && a[j] > v) {
      a[j + 1] = a[j];
      j--;
    }
    a[j + 1] = v;
  }
}

int main(void) {
  uint64_t seed = 1;
  uint64_t sum = 0;
  uint64_t x = 0;
  for (int i = 0; i < N; i++) {
    keys[i] = (int64_t)lcg(&seed) - (1ll << 52);
    sum += (uint64_t)keys[i];
    x ^= (uint64_t)keys[i];
  }
  perf_begin();
  insertion_sort(keys, N / 2);
  quicksort(keys, 0, N - 1);
  perf_end(N);
  for (int i = 1; i < N; i++) {
    if (keys[i - 1] > keys[i]) return 1;
  }
  for (int i = 0; i < N; i++) {
    sum -= (uint64_t)keys[i];
    x ^= (uint64_t)keys[i];
  }
  return (sum != 0 || x != 0) ? 2 : 0;
}
