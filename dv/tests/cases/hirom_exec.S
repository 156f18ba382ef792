# Code from a second executable region above 4 GiB: the bench's core map (tb) adds the high
# ROM window at 0x1_0000_0000 (64 KiB, an executable device region; integration guide,
# "Memory map"). The program calls a routine there that loops, branches, mixes compressed
# and full-size instructions across 16-byte fetch blocks, loads a constant from its own
# region (an uncached device read) and returns a sum. Then a fetch just past the window
# (0x1_0001_0000, outside every region) must take an instruction access fault with mtval =
# that address, and a load there a load access fault. On Spike the window is a RAM region and
# the address past it is unmapped: the same results.
#include "test_macros.h"

  .equ HIROM_BASE, 0x100000000
  .equ HIROM_END, 0x100010000
  .equ HIROM_TAIL, 0x1e  /* offset of hirom_tail: its first instruction ends in the next block */

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    s2, 0
  li    s4, 0
  li    t1, HIROM_BASE
  jalr  ra, 0(t1)
  CHECK(1, s2, 0)
  CHECK(2, a0, 55 + 0x1234)
  # Twice: the lines are in the instruction cache now.
  li    t1, HIROM_BASE
  jalr  ra, 0(t1)
  CHECK(3, a0, 55 + 0x1234)
  # A call to the routine's tail: a full-size instruction across two fetch blocks.
  li    t1, HIROM_BASE + HIROM_TAIL
  li    a0, 7
  jalr  ra, 0(t1)
  CHECK(4, a0, 7 + 0x1234)
  # Fetch past the window: the handler returns to ra.
  li    s4, 1
  li    s2, 0
  li    a1, HIROM_END
  auipc ra, 0
  addi  ra, ra, 12
  jr    a1
  li    s4, 0
  CHECK(5, s2, 1)
  CHECK_REG(6, s3, a1)
  # Load past the window.
  li    s2, 0
  ld    a2, 0(a1)
  CHECK(7, s2, 5)
  CHECK_REG(8, s3, a1)
  PASS

  # Handler: s2 = mcause, s3 = mtval; returns to ra for a fetch fault (s4 set), else skips.
  .balign 4
mtrap:
  MTRAP_RECORD_FAULT

  # The routine in the high ROM window: a0 = 1 + 2 + ... + 10, plus the word at hirom_data.
  .section .hirom, "ax"
  .option rvc
  .globl hirom_entry
hirom_entry:
  li    a0, 0
  li    a2, 10
1:
  c.add a0, a2
  addi  a2, a2, -1
  c.bnez a2, 1b
  j     hirom_tail
  .org  HIROM_TAIL
  .globl hirom_tail
hirom_tail:
  lla   t3, hirom_data
  lw    t4, 0(t3)
  add   a0, a0, t4
  c.jr  ra
  .balign 16
hirom_data:
  .word 0x1234

TOHOST_BLOCK
