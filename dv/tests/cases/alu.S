# Integer register and immediate operations of RV64I: add/sub, logic, compares, LUI, AUIPC,
# with operands at the sign and carry boundaries.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    a0, 0x7fffffffffffffff
  li    a1, 1
  add   a2, a0, a1
  CHECK(1, a2, 0x8000000000000000)
  sub   a3, a1, a0
  CHECK(2, a3, 0x8000000000000002)
  li    a4, -1
  add   a5, a4, a1
  CHECK(3, a5, 0)
  li    a0, 0x0f0f0f0f0f0f0f0f
  li    a1, 0x00ff00ff00ff00ff
  and   a2, a0, a1
  CHECK(4, a2, 0x000f000f000f000f)
  or    a2, a0, a1
  CHECK(5, a2, 0x0fff0fff0fff0fff)
  xor   a2, a0, a1
  CHECK(6, a2, 0x0ff00ff00ff00ff0)
  andi  a2, a0, -16
  CHECK(7, a2, 0x0f0f0f0f0f0f0f00)
  ori   a2, a1, 0x700
  CHECK(8, a2, 0x00ff00ff00ff07ff)
  xori  a2, a1, -1
  CHECK(9, a2, 0xff00ff00ff00ff00)
  li    a0, -5
  li    a1, 3
  slt   a2, a0, a1
  CHECK(10, a2, 1)
  sltu  a2, a0, a1
  CHECK(11, a2, 0)
  slti  a2, a0, -4
  CHECK(12, a2, 1)
  sltiu a2, a1, -1
  CHECK(13, a2, 1)
  sltiu a2, zero, 1
  CHECK(14, a2, 1)
  addi  a2, zero, -2048
  CHECK(15, a2, -2048)
  addi  a2, a2, 2047
  CHECK(16, a2, -1)
  lui   a2, 0x80000
  CHECK(17, a2, 0xffffffff80000000)
  lui   a2, 0x7ffff
  CHECK(18, a2, 0x7ffff000)
1:
  auipc a2, 0
  la    a3, 1b
  sub   a2, a2, a3
  CHECK(19, a2, 0)
  # A chain of dependent single-cycle operations (pair candidates).
  li    a0, 1
  addi  a0, a0, 2
  slli  a0, a0, 4
  xori  a0, a0, 0x55
  add   a1, a0, a0
  sub   a1, a1, a0
  CHECK(20, a1, 0x65)
  # Writes to x0 are discarded.
  addi  zero, zero, 5
  add   a2, zero, zero
  CHECK(21, a2, 0)
  PASS

TOHOST_BLOCK
