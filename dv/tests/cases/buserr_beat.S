# Bus errors on one beat of a cacheable refill (the integration guide, "Bus errors": SLVERR
# and DECERR become access faults on the instruction that caused the access, and a refill
# that fails is not installed). The program declares three ranges of one 16-byte beat each,
# answered with SLVERR by the bench's AXI slave while the other beats of their line answer
# OKAY: the first beat of line A, a middle beat (the third) of line B and the last beat of
# the third, C. A load of any byte of those lines, in a beat that failed or in one that did
# not, takes a load access fault with mtval = the load's address, a second load of the line
# faults again (the line was not installed), and the neighbouring lines answer with their
# data. A data cache that kept only one beat's error, or installed the line, loads data
# where the reference model faults. Spike cannot see the errors: from wh_spike_until_begin
# on only the reference model checks the run. Cover: at least 9 bus errors.
#include "test_macros.h"
#include "mem_test.h"

  .equ LINE_A, 0x80810000
  .equ LINE_B, 0x80810100
  .equ LINE_C, 0x80810200

  .globl wh_axi_beat_slverr_lo
  .globl wh_axi_beat_slverr_hi
  .globl wh_axi_beat_slverr2_lo
  .globl wh_axi_beat_slverr2_hi
  .globl wh_axi_beat_slverr3_lo
  .globl wh_axi_beat_slverr3_hi
  .set wh_axi_beat_slverr_lo, LINE_A
  .set wh_axi_beat_slverr_hi, LINE_A + 0xf
  .set wh_axi_beat_slverr2_lo, LINE_B + 0x20
  .set wh_axi_beat_slverr2_hi, LINE_B + 0x2f
  .set wh_axi_beat_slverr3_lo, LINE_C + 0x30
  .set wh_axi_beat_slverr3_hi, LINE_C + 0x3f

/* The instruction (the remaining arguments) must fault with `cause` and mtval = `addr`. */
#define FAULTS(num, cause, addr, ...) \
  li    s2, 0;                         \
  __VA_ARGS__;                         \
  CHECK(num, s2, cause);               \
  li    t0, addr;                      \
  CHECK_REG(num + 50, s3, t0)

  .option norvc
  REQUIRE_COVER_N(CovBusError, 9)
  .section .text.init
  .globl _start
_start:
  PMP_ALLOW_ALL
  la    t0, mtrap
  csrw  mtvec, t0
  .globl wh_spike_until_begin
wh_spike_until_begin:
  li    a0, LINE_A
  li    a1, LINE_B
  li    a2, LINE_C
  # Line A, error on its first beat: a load of the failing beat and one of the last beat.
  FAULTS(1, 5, LINE_A + 0x8, ld a3, 0x8(a0))
  FAULTS(2, 5, LINE_A + 0x38, ld a3, 0x38(a0))
  FAULTS(3, 5, LINE_A + 0x8, ld a3, 0x8(a0))
  # Line B, error on its third beat: loads of the first beat, the failing one, the last.
  FAULTS(4, 5, LINE_B + 0x4, lw a3, 0x4(a1))
  FAULTS(5, 5, LINE_B + 0x20, ld a3, 0x20(a1))
  FAULTS(6, 5, LINE_B + 0x3e, lhu a3, 0x3e(a1))
  # Line C, error on its last beat: loads of the first beat and the failing one.
  FAULTS(7, 5, LINE_C + 0x0, ld a3, 0x0(a2))
  FAULTS(8, 5, LINE_C + 0x31, lbu a3, 0x31(a2))
  FAULTS(9, 5, LINE_C + 0x0, ld a3, 0x0(a2))
  # The lines next to them answer: a store and a load of each.
  li    a4, LINE_A + 0x40
  li    t1, 0x1111222233334444
  sd    t1, 0(a4)
  ld    a3, 0(a4)
  CHECK_REG(10, a3, t1)
  li    a4, LINE_B - 0x8
  li    t1, 0x5555666677778888
  sd    t1, 0(a4)
  ld    a3, 0(a4)
  CHECK_REG(11, a3, t1)
  li    a4, LINE_C + 0x40
  li    t1, 0x1234
  sd    t1, 0(a4)
  ld    a3, 0(a4)
  CHECK_REG(12, a3, t1)
  PASS

  # Access faults: record mcause and mtval, count, skip the instruction (no RVC here).
mtrap:
  csrr  s2, mcause
  csrr  s3, mtval
  csrr  t0, mepc
  addi  t0, t0, 4
  csrw  mepc, t0
  mret
  .globl wh_spike_until_end
wh_spike_until_end:

TOHOST_BLOCK
