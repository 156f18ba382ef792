# Performance: mispredicted branches. The same loop runs twice over 1024 iterations: first
# with a branch whose direction follows a fixed pattern the predictor learns, then with a
# pseudo-random direction (an LFSR bit). aux0 = cycles of the predictable run, cycles = the
# random run, units = iterations; aux1 = taken branches of the random run. The bench derives
# the cycles per mispredict from the difference (about half the random branches mispredict).
# Target: at most 14 cycles from resolution to correct-path issue.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  # Predictable run: direction = bit 0 of the iteration count (alternating).
  li    a1, 1024
  li    a2, 0
  csrr  s7, mcycle
1:
  andi  a3, a1, 1
  beqz  a3, 2f
  addi  a2, a2, 1
2:
  addi  a1, a1, -1
  bnez  a1, 1b
  csrr  t0, mcycle
  sub   s7, t0, s7
  # Random run: direction = bit 0 of a 16-bit Galois LFSR.
  li    a1, 1024
  li    a2, 0
  li    a4, 0xace1
  li    a5, 0xb400
  PERF_BEGIN
3:
  andi  a3, a4, 1
  srli  a4, a4, 1
  beqz  a3, 4f
  xor   a4, a4, a5
  addi  a2, a2, 1
4:
  addi  a1, a1, -1
  bnez  a1, 3b
  PERF_END(1024)
  la    t4, wh_perf
  sd    s7, 40(t4)
  sd    a2, 48(t4)
  PASS

WH_PERF_BLOCK
TOHOST_BLOCK
