# Shifts of RV64I: register and immediate forms, six-bit shift amounts, arithmetic shifts of
# negative values, and shift amounts taken from the low bits of rs2 only.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    a0, 0x8000000000000001
  slli  a1, a0, 1
  CHECK(1, a1, 2)
  slli  a1, a0, 63
  CHECK(2, a1, 0x8000000000000000)
  srli  a1, a0, 63
  CHECK(3, a1, 1)
  srai  a1, a0, 63
  CHECK(4, a1, -1)
  srai  a1, a0, 4
  CHECK(5, a1, 0xf800000000000000)
  li    a2, 68
  sll   a1, a0, a2
  CHECK(6, a1, 0x10)
  srl   a1, a0, a2
  CHECK(7, a1, 0x0800000000000000)
  sra   a1, a0, a2
  CHECK(8, a1, 0xf800000000000000)
  li    a2, -1
  srl   a1, a0, a2
  CHECK(9, a1, 1)
  li    a0, 0x123456789abcdef0
  srli  a1, a0, 32
  CHECK(10, a1, 0x12345678)
  slli  a1, a0, 0
  CHECK(11, a1, 0x123456789abcdef0)
  PASS

TOHOST_BLOCK
