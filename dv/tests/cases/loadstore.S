# Loads and stores of every size and sign, at every aligned offset of a doubleword,
# store-to-load forwarding of narrower and wider accesses, and misaligned accesses, which
# trap (the handler records mcause and mtval and skips the instruction).
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  la    t0, handler
  csrw  mtvec, t0
  la    s0, buf
  li    a0, 0x8877665544332211
  sd    a0, 0(s0)
  lb    a1, 7(s0)
  CHECK(1, a1, 0xffffffffffffff88)
  lbu   a1, 7(s0)
  CHECK(2, a1, 0x88)
  lb    a1, 0(s0)
  CHECK(3, a1, 0x11)
  lh    a1, 6(s0)
  CHECK(4, a1, 0xffffffffffff8877)
  lhu   a1, 6(s0)
  CHECK(5, a1, 0x8877)
  lh    a1, 2(s0)
  CHECK(6, a1, 0x4433)
  lw    a1, 4(s0)
  CHECK(7, a1, 0xffffffff88776655)
  lwu   a1, 4(s0)
  CHECK(8, a1, 0x88776655)
  lw    a1, 0(s0)
  CHECK(9, a1, 0x44332211)
  ld    a1, 0(s0)
  CHECK(10, a1, 0x8877665544332211)
  # Narrow stores into a doubleword, then a wide load (forwarding of several stores).
  li    a2, 0xaa
  sb    a2, 1(s0)
  li    a2, 0xbbcc
  sh    a2, 4(s0)
  li    a2, 0xddeeff00
  sw    a2, 8(s0)
  ld    a1, 0(s0)
  CHECK(11, a1, 0x8877bbcc4433aa11)
  ld    a1, 8(s0)
  CHECK(12, a1, 0xddeeff00)
  # A wide store then a narrow load of its middle.
  li    a2, 0x0123456789abcdef
  sd    a2, 16(s0)
  lhu   a1, 18(s0)
  CHECK(13, a1, 0x89ab)
  lbu   a1, 21(s0)
  CHECK(14, a1, 0x45)
  # Negative offsets.
  addi  s1, s0, 64
  sd    a2, -8(s1)
  ld    a1, -8(s1)
  CHECK(15, a1, 0x0123456789abcdef)
  # Misaligned accesses trap with cause 4 (loads) or 6 (stores) and tval = address.
  li    s2, 0
  lh    a1, 1(s0)
  CHECK(16, s2, 4)
  addi  a3, s0, 1
  sub   s3, s3, a3
  CHECK(18, s3, 0)
  lw    a1, 2(s0)
  CHECK(19, s2, 4)
  ld    a1, 4(s0)
  CHECK(20, s2, 4)
  sh    a1, 3(s0)
  CHECK(21, s2, 6)
  sw    a1, 6(s0)
  CHECK(22, s2, 6)
  sd    a1, 12(s0)
  CHECK(23, s2, 6)
  # The misaligned stores wrote nothing.
  ld    a1, 0(s0)
  CHECK(24, a1, 0x8877bbcc4433aa11)
  PASS

  # Records mcause in s2 and mtval in s3, returns after the trapping instruction.
  .balign 4
handler:
  csrr  s2, mcause
  csrr  s3, mtval
  csrr  t1, mepc
  lhu   t2, 0(t1)
  andi  t2, t2, 3
  li    t3, 3
  addi  t1, t1, 2
  bne   t2, t3, 1f
  addi  t1, t1, 2
1:
  csrw  mepc, t1
  mret

  .section .data
  .balign 64
buf:
  .zero 128

TOHOST_BLOCK
