// Integer kernel: bitwise CRC-32 (reflected, polynomial 0xEDB88320) over a 2 KiB buffer,
// and the table-driven form over the same data; both must give the standard check value of
// "123456789" (0xCBF43926) first, then agree with each other.
#include <stdint.h>

#include "wh_perf.h"

#define LEN 2048

static uint8_t buf[LEN];
static uint32_t table[256];

static uint32_t crc_bitwise(const uint8_t *p, int n) {
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < n; i++) {
    crc ^= p[i];
    for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1u));
  }
  return ~crc;
}

static uint32_t crc_table(const uint8_t *p, int n) {
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < n; i++) crc = table[(crc ^ p[i]) & 0xff] ^ (crc >> 8);
  return ~crc;
}

int main(void) {
  static const uint8_t check[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xedb88320u & -(c & 1u));
    table[i] = c;
  }
  if (crc_bitwise(check, 9) != 0xcbf43926u) return 1;
  if (crc_table(check, 9) != 0xcbf43926u) return 2;
  for (int i = 0; i < LEN; i++) buf[i] = (uint8_t)(i * 7 + (i >> 3));
  perf_begin();
  uint32_t a = crc_bitwise(buf, LEN / 4);
  uint32_t b = crc_table(buf, LEN);
  perf_end(LEN / 4 + LEN);
  uint32_t c = crc_table(buf, LEN / 4);
  if (a != c) return 3;
  wh_perf[5] = b;
  return 0;
}
