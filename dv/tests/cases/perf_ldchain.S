# Performance: L1-hit load-to-use latency by pointer chasing in a 4 KiB ring that stays in
# the data cache (one warm pass first). Each step is one load whose address is the previous
# load's result. Target: 3 cycles from an L1-hit load to its consumer, so cycles per load = 3.
# units = loads in the measured chain.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  # Ring of 64 entries, stride 64 bytes (one line each), each pointing at the next.
  la    a0, ring
  li    a1, 63
  mv    a2, a0
1:
  addi  a3, a2, 64
  sd    a3, 0(a2)
  mv    a2, a3
  addi  a1, a1, -1
  bnez  a1, 1b
  sd    a0, 0(a2)
  # Warm pass.
  li    a1, 64
2:
  ld    a0, 0(a0)
  addi  a1, a1, -1
  bnez  a1, 2b
  li    a1, 64
  PERF_BEGIN
3:
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  ld    a0, 0(a0)
  addi  a1, a1, -1
  bnez  a1, 3b
  PERF_END(512)
  la    a2, ring
  sub   a2, a0, a2
  CHECK(1, a2, 0)
  PASS

WH_PERF_BLOCK
  .section .data
  .balign 4096
ring:
  .zero 4096
TOHOST_BLOCK
