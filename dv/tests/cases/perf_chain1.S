# Performance: one chain of dependent single-cycle adds (4096 adds in an unrolled loop).
# Target: at least 0.9 instructions per cycle per chain with grouping on, 0.5 with it off.
# units = adds in the chain; aux0 = chains.
#include "test_macros.h"

#define ADD8 \
  addi  a0, a0, 1; addi a0, a0, 1; addi a0, a0, 1; addi a0, a0, 1; \
  addi  a0, a0, 1; addi a0, a0, 1; addi a0, a0, 1; addi a0, a0, 1

  .section .text.init
  .globl _start
_start:
  li    a0, 0
  li    a1, 64
  # Warm the instruction cache and the predictor with one pass.
  call  body
  li    a0, 0
  li    a1, 64
  PERF_BEGIN
  call  body
  PERF_END(4096)
  la    t4, wh_perf
  li    t0, 1
  sd    t0, 40(t4)
  CHECK(1, a0, 4096)
  PASS

  .balign 64
body:
1:
  ADD8
  ADD8
  ADD8
  ADD8
  ADD8
  ADD8
  ADD8
  ADD8
  addi  a1, a1, -1
  bnez  a1, 1b
  ret

WH_PERF_BLOCK
TOHOST_BLOCK
