# Zicsr: CSRRW/RS/RC and their immediate forms, reads without writes (rs1 = x0), writes
# without reads (rd = x0), WARL fields of mstatus/mtvec/mepc, the S-mode views of mstatus, mie
# and mip, counters readable (values compared loosely), and the illegal accesses: a write to a
# read-only CSR and an unknown CSR; mconfigptr reads 0.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  la    t0, handler
  csrw  mtvec, t0
  li    a0, 0x5a5a
  csrw  mscratch, a0
  csrr  a1, mscratch
  CHECK(1, a1, 0x5a5a)
  li    a0, 0xff
  csrrs a1, mscratch, a0
  CHECK(2, a1, 0x5a5a)
  csrr  a1, mscratch
  CHECK(3, a1, 0x5aff)
  li    a0, 0x0f0f
  csrrc a1, mscratch, a0
  csrr  a1, mscratch
  CHECK(4, a1, 0x50f0)
  csrrwi a1, mscratch, 0x1f
  CHECK(5, a1, 0x50f0)
  csrrsi a1, mscratch, 0x20 - 0x20 + 0x10
  csrr  a1, mscratch
  CHECK(6, a1, 0x1f)
  csrrci a1, mscratch, 0x3
  csrr  a1, mscratch
  CHECK(7, a1, 0x1c)
  csrrs a1, mscratch, zero
  CHECK(8, a1, 0x1c)
  # sscratch, sepc alignment, stvec mode bit 1 cleared.
  li    a0, -1
  csrw  sscratch, a0
  csrr  a1, sscratch
  CHECK(9, a1, -1)
  csrw  sepc, a0
  csrr  a1, sepc
  CHECK(10, a1, -2)
  csrw  mepc, a0
  csrr  a1, mepc
  CHECK(11, a1, -2)
  li    a0, 0x80000003
  csrw  stvec, a0
  csrr  a1, stvec
  CHECK(12, a1, 0x80000001)
  # mstatus: SIE/SPIE/SPP/MPP through the S view; MPP = 2 is not kept.
  li    a0, 0x1122
  csrs  mstatus, a0
  csrr  a1, sstatus
  li    a2, 0x122
  and   a1, a1, a2
  CHECK(13, a1, 0x122)
  li    a0, 0x1800
  csrc  mstatus, a0
  li    a0, 0x1000
  csrs  mstatus, a0
  csrr  a1, mstatus
  srli  a1, a1, 11
  andi  a1, a1, 3
  CHECK(14, a1, 0)
  li    a0, 0x122
  csrc  sstatus, a0
  csrr  a1, sstatus
  and   a1, a1, a2
  CHECK(15, a1, 0)
  # mie/mideleg and the S-mode view.
  li    a0, 0x222
  csrw  mideleg, a0
  csrr  a1, mideleg
  CHECK(16, a1, 0x222)
  li    a0, 0xaaa
  csrw  mie, a0
  csrr  a1, sie
  CHECK(17, a1, 0x222)
  csrw  sie, zero
  csrr  a1, mie
  CHECK(18, a1, 0x888)
  csrw  mie, zero
  li    a0, 0xb1f0
  csrw  medeleg, a0
  csrr  a1, medeleg
  CHECK(19, a1, 0xb1f0)
  csrw  medeleg, zero
  csrw  mideleg, zero
  # Identification and counters (values taken from the core).
  csrr  a1, misa
  CHECK(20, a1, 0x8000000000141105)
  csrr  a1, mhartid
  CHECK(21, a1, 0)
  csrr  a1, mcycle
  csrr  a1, minstret
  rdcycle a1
  rdinstret a1
  rdtime a1
  csrr  a1, mhpmcounter3
  # Illegal: write to a read-only CSR, an unknown CSR, a debug CSR outside debug mode.
  li    s2, 0
  csrw  mhartid, a0
  CHECK(22, s2, 2)
  li    s2, 0
  csrr  a1, 0x7ff
  CHECK(23, s2, 2)
  li    s2, 0
  csrr  a1, dcsr
  CHECK(24, s2, 2)
  li    s2, 0
  csrrs a1, cycle, a0
  CHECK(25, s2, 2)
  # mconfigptr is read-only; this core has no configuration structure, so it reads 0.
  li    s2, 0
  li    a1, 1
  csrr  a1, mconfigptr
  CHECK(26, s2, 0)
  CHECK(27, a1, 0)
  PASS

  .balign 4
handler:
  csrr  s2, mcause
  csrr  s3, mtval
  csrr  t1, mepc
  addi  t1, t1, 4
  csrw  mepc, t1
  mret

TOHOST_BLOCK
