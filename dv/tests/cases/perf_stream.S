# Performance: streaming loads that miss the L1: one doubleword load per 64-byte line over
# 256 KiB never touched before (eight times the L1), with independent addresses so the misses
# overlap. Target: at least 4 bytes per cycle from AXI. units = bytes of lines fetched.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    s0, 0x80200000
  li    a1, 4096
  li    a5, 0
  PERF_BEGIN
1:
  ld    a2, 0(s0)
  ld    a3, 64(s0)
  ld    a4, 128(s0)
  ld    a6, 192(s0)
  add   a5, a5, a2
  add   a5, a5, a3
  add   a5, a5, a4
  add   a5, a5, a6
  addi  s0, s0, 256
  addi  a1, a1, -4
  bnez  a1, 1b
  PERF_END(262144)
  CHECK(1, a5, 0)
  PASS

WH_PERF_BLOCK
TOHOST_BLOCK
