# M extension: products (low and the three high forms), division and remainder with division
# by zero and signed overflow, and the W forms.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    a0, 0x123456789
  li    a1, -3
  mul   a2, a0, a1
  CHECK(1, a2, 0xfffffffc962fc965)
  mulh  a2, a0, a1
  CHECK(2, a2, -1)
  mulhu a2, a0, a1
  CHECK(3, a2, 0x123456788)
  mulhsu a2, a1, a0
  CHECK(4, a2, -1)
  li    a3, 0x8000000000000000
  mulh  a2, a3, a3
  CHECK(5, a2, 0x4000000000000000)
  mulhsu a2, a3, a1
  CHECK(6, a2, 0x8000000000000001)
  mulw  a2, a0, a1
  CHECK(7, a2, 0xffffffff962fc965)
  # Division.
  li    a0, -7
  li    a1, 2
  div   a2, a0, a1
  CHECK(8, a2, -3)
  rem   a2, a0, a1
  CHECK(9, a2, -1)
  divu  a2, a0, a1
  CHECK(10, a2, 0x7ffffffffffffffc)
  remu  a2, a0, a1
  CHECK(11, a2, 1)
  # Division by zero.
  div   a2, a0, zero
  CHECK(12, a2, -1)
  divu  a2, a0, zero
  CHECK(13, a2, -1)
  rem   a2, a0, zero
  CHECK(14, a2, -7)
  remu  a2, a0, zero
  CHECK(15, a2, -7)
  # Signed overflow.
  li    a4, -1
  div   a2, a3, a4
  CHECK(16, a2, 0x8000000000000000)
  rem   a2, a3, a4
  CHECK(17, a2, 0)
  # W forms.
  li    a0, 0xffffffff80000000
  divw  a2, a0, a4
  CHECK(18, a2, 0xffffffff80000000)
  remw  a2, a0, a4
  CHECK(19, a2, 0)
  divw  a2, a0, zero
  CHECK(20, a2, -1)
  remw  a2, a0, zero
  CHECK(21, a2, 0xffffffff80000000)
  li    a0, 0x100000007
  li    a1, 2
  divuw a2, a0, a1
  CHECK(22, a2, 3)
  remuw a2, a0, a1
  CHECK(23, a2, 1)
  divuw a2, a4, a1
  CHECK(24, a2, 0x7fffffff)
  remuw a2, a0, zero
  CHECK(25, a2, 7)
  # A dependent chain of products and a division using them.
  li    a0, 3
  mul   a0, a0, a0
  mul   a0, a0, a0
  mul   a0, a0, a0
  li    a1, 7
  divu  a2, a0, a1
  remu  a3, a0, a1
  CHECK(26, a2, 937)
  CHECK(27, a3, 2)
  PASS

TOHOST_BLOCK
