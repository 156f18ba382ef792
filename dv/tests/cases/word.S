# RV64 W operations: 32-bit results sign-extended to 64 bits, shifts on five-bit amounts,
# overflow into bit 31.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    a0, 0x7fffffff
  addiw a1, a0, 1
  CHECK(1, a1, 0xffffffff80000000)
  li    a0, 0xffffffff00000005
  addiw a1, a0, 0
  CHECK(2, a1, 5)
  li    a2, 0x100000003
  addw  a1, a0, a2
  CHECK(3, a1, 8)
  subw  a1, a2, a0
  CHECK(4, a1, -2)
  li    a0, 0x80000001
  slliw a1, a0, 1
  CHECK(5, a1, 2)
  srliw a1, a0, 1
  CHECK(6, a1, 0x40000000)
  sraiw a1, a0, 1
  CHECK(7, a1, 0xffffffffc0000000)
  li    a2, 33
  sllw  a1, a0, a2
  CHECK(8, a1, 2)
  srlw  a1, a0, a2
  CHECK(9, a1, 0x40000000)
  sraw  a1, a0, a2
  CHECK(10, a1, 0xffffffffc0000000)
  li    a0, 0x12345678ffffffff
  srliw a1, a0, 0
  CHECK(11, a1, -1)
  sext.w a1, a0
  CHECK(12, a1, -1)
  PASS

TOHOST_BLOCK
