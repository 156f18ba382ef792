# Performance: four independent chains of dependent single-cycle adds, interleaved
# (4 x 2048 adds). Target: at least 0.7 instructions per cycle per chain with grouping on.
# units = adds per chain; aux0 = chains.
#include "test_macros.h"

#define ADD4X2 \
  addi  a0, a0, 1; addi a2, a2, 1; addi a3, a3, 1; addi a4, a4, 1; \
  addi  a0, a0, 1; addi a2, a2, 1; addi a3, a3, 1; addi a4, a4, 1

  .section .text.init
  .globl _start
_start:
  li    a1, 64
  call  body
  li    a0, 0
  li    a2, 0
  li    a3, 0
  li    a4, 0
  li    a1, 64
  PERF_BEGIN
  call  body
  PERF_END(2048)
  la    t4, wh_perf
  li    t0, 4
  sd    t0, 40(t4)
  CHECK(1, a0, 2048)
  CHECK(2, a4, 2048)
  PASS

  .balign 64
body:
1:
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  ADD4X2
  addi  a1, a1, -1
  bnez  a1, 1b
  ret

WH_PERF_BLOCK
TOHOST_BLOCK
