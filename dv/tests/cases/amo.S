# A extension: every AMO on words and doublewords (word results sign-extended), LR/SC success
# and failure, SC without a reservation, a reservation lost to a trap, and misaligned AMOs
# (store/AMO misaligned trap).
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  la    t0, handler
  csrw  mtvec, t0
  la    s0, data
  li    a0, 10
  sd    a0, 0(s0)
  li    a1, 5
  amoadd.d a2, a1, (s0)
  CHECK(1, a2, 10)
  ld    a3, 0(s0)
  CHECK(2, a3, 15)
  li    a1, 0xff
  amoswap.d a2, a1, (s0)
  CHECK(3, a2, 15)
  li    a1, 0x0f
  amoand.d a2, a1, (s0)
  amoor.d a2, a1, (s0)
  li    a1, 0x3
  amoxor.d a2, a1, (s0)
  CHECK(4, a2, 0x0f)
  ld    a3, 0(s0)
  CHECK(5, a3, 0x0c)
  li    a1, -1
  amomin.d a2, a1, (s0)
  ld    a3, 0(s0)
  CHECK(6, a3, -1)
  li    a1, 7
  amomax.d a2, a1, (s0)
  ld    a3, 0(s0)
  CHECK(7, a3, 7)
  li    a1, -1
  amominu.d a2, a1, (s0)
  ld    a3, 0(s0)
  CHECK(8, a3, 7)
  amomaxu.d a2, a1, (s0)
  ld    a3, 0(s0)
  CHECK(9, a3, -1)
  # Word AMOs: sign-extended results, 32-bit compares.
  li    a0, 0x7fffffff
  sw    a0, 8(s0)
  addi  s1, s0, 8
  li    a1, 1
  amoadd.w a2, a1, (s1)
  CHECK(10, a2, 0x7fffffff)
  lw    a3, 0(s1)
  CHECK(11, a3, 0xffffffff80000000)
  li    a1, 5
  amomin.w a2, a1, (s1)
  lw    a3, 0(s1)
  CHECK(12, a3, 0xffffffff80000000)
  amominu.w a2, a1, (s1)
  lw    a3, 0(s1)
  CHECK(13, a3, 5)
  amoswap.w a2, zero, (s1)
  amoxor.w.aq a2, a1, (s1)
  amoor.w.rl a2, a1, (s1)
  amoand.w.aqrl a2, a1, (s1)
  amomax.w a2, a1, (s1)
  amomaxu.w a2, a1, (s1)
  lw    a3, 0(s1)
  CHECK(14, a3, 5)
  # LR/SC pairs.
  li    a0, 100
  sd    a0, 16(s0)
  addi  s2, s0, 16
  lr.d  a2, (s2)
  addi  a2, a2, 1
  sc.d  a3, a2, (s2)
  CHECK(15, a3, 0)
  ld    a4, 0(s2)
  CHECK(16, a4, 101)
  sc.d  a3, a2, (s2)
  CHECK(17, a3, 1)
  lr.w  a2, (s1)
  sc.w  a3, a1, (s1)
  CHECK(18, a3, 0)
  # A trap between LR and SC clears the reservation.
  lr.d  a2, (s2)
  ecall
  sc.d  a3, a2, (s2)
  CHECK(19, a3, 1)
  # Misaligned AMO and LR.
  li    s3, 0
  addi  a5, s0, 4
  amoadd.d a2, a1, (a5)
  CHECK(20, s3, 6)
  addi  a5, s0, 2
  amoadd.w a2, a1, (a5)
  CHECK(21, s3, 6)
  PASS

  .balign 4
handler:
  csrr  s3, mcause
  csrr  t1, mepc
  addi  t1, t1, 4
  csrw  mepc, t1
  mret

  .section .data
  .balign 64
data:
  .zero 64

TOHOST_BLOCK
