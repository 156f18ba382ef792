# Data-match triggers in M-mode with action 0 (RISC-V External Debug Support, "Trigger
# Module", mcontrol6 with select = 1): each access that fires takes a breakpoint exception
# (mcause 3, mepc = the access, mtval = its virtual address) and does not retire (a load leaves
# its destination, a store its memory unchanged); each that does not fire completes. Cases:
# load data with match equal at each size (8, 32 and 64-bit; a 64-bit load does not fire a
# 32-bit trigger, a byte load fires on the memory's byte whether zero- or sign-extended into
# the register, and only the low 8 bits of tdata2 take part), NAPOT, >=, <, mask low and mask
# high; store data at 32 bits (the low 32 bits of rs2) and at size 0 with a 64-bit store; a
# chain of an address trigger and a data trigger on loads and on stores (fires only when both
# match the same access); the load data trigger after a misaligned load's fault; tinfo of an
# mcontrol6 trigger and of the icount trigger; last, a store data trigger on a misaligned
# store, which the specification's priority order ("Synchronous exception priority") puts
# before the misalignment. action 0 in M-mode needs mstatus.MIE (the specification's
# reentrancy rule without tcontrol, doc/registers.rst); mie enables no interrupt. The handler
# records mcause, mepc and mtval in s2, s3, s4 and skips the instruction. Spike's trigger
# module differs from the core's in what the register reference documents (hit bits, the
# WARL fields), so the log comparison with Spike covers the program up to the first trigger
# write (wh_spike_until_begin) and the reference model checks the rest.
#include "test_macros.h"

#define MC6       (6 << 60)
#define SEL       (1 << 21)
#define SIZE(n)   ((n) << 16)
#define MATCH(n)  ((n) << 7)
#define CHAIN     (1 << 11)
#define MMODE     (1 << 6)
#define STORE     2
#define LOAD      1
#define LD_DATA(size, match)  (MC6 | SEL | SIZE(size) | MATCH(match) | MMODE | LOAD)
#define ST_DATA(size, match)  (MC6 | SEL | SIZE(size) | MATCH(match) | MMODE | STORE)

/* Trigger idx: tdata1 = 0, tdata2 = t2 (a constant, or a register with ARM_REG), tdata1 =
   t1. Uses t0. */
#define ARM(idx, t1, t2) \
  li    t0, idx;         \
  csrw  tselect, t0;     \
  csrw  tdata1, x0;      \
  li    t0, t2;          \
  csrw  tdata2, t0;      \
  li    t0, t1;          \
  csrw  tdata1, t0

#define ARM_REG(idx, t1, reg) \
  li    t0, idx;         \
  csrw  tselect, t0;     \
  csrw  tdata1, x0;      \
  csrw  tdata2, reg;     \
  li    t0, t1;          \
  csrw  tdata1, t0

#define DISARM(idx)      \
  li    t0, idx;         \
  csrw  tselect, t0;     \
  csrw  tdata1, x0

/* The access (the remaining arguments) fires: breakpoint, mepc = it, mtval = areg. */
#define FIRES(num, areg, ...)       \
  li    s2, 0;                      \
7:                                  \
  __VA_ARGS__;                      \
  la    s5, 7b;                     \
  CHECK(num, s2, 3);                \
  CHECK_REG(num + 100, s3, s5);     \
  CHECK_REG(num + 200, s4, areg)

/* The access does not fire (and takes no trap). */
#define NOFIRE(num, ...)            \
  li    s2, 0;                      \
  __VA_ARGS__;                      \
  CHECK(num, s2, 0)

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  csrw  mie, x0
  csrsi mstatus, 8
  la    a0, buf
  addi  a3, a0, 8
  addi  a4, a0, 24
  .globl wh_spike_until_begin
wh_spike_until_begin:
  # Load data, match equal, 64-bit.
  ARM(0, LD_DATA(5, 0), 0x1122334455667788)
  li    a1, 0x5a
  FIRES(1, a0, ld a1, 0(a0))
  CHECK(2, a1, 0x5a)
  NOFIRE(3, ld a1, 8(a0))
  CHECK(4, a1, 0x10)
  # 32-bit.
  ARM(0, LD_DATA(3, 0), 0x55667788)
  NOFIRE(5, ld a1, 0(a0))
  FIRES(6, a0, lwu a1, 0(a0))
  FIRES(7, a0, lw a1, 0(a0))
  NOFIRE(8, lw a1, 4(a0))
  CHECK(9, a1, 0x11223344)
  # 8-bit: the low 8 bits of tdata2 (0x188) against the memory's byte.
  ARM(0, LD_DATA(1, 0), 0x188)
  FIRES(10, a0, lbu a1, 0(a0))
  FIRES(11, a0, lb a1, 0(a0))
  NOFIRE(12, lbu a1, 1(a0))
  NOFIRE(13, lh a1, 0(a0))
  # NAPOT: seven trailing ones, the low eight bits ignored.
  ARM(0, LD_DATA(5, 1), 0x112233445566777f)
  FIRES(14, a0, ld a1, 0(a0))
  NOFIRE(15, ld a1, 8(a0))
  # >= and < (unsigned).
  ARM(0, LD_DATA(5, 2), 0x1000)
  FIRES(16, a0, ld a1, 0(a0))
  NOFIRE(17, ld a1, 8(a0))
  ARM(0, LD_DATA(5, 3), 0x1000)
  NOFIRE(18, ld a1, 0(a0))
  FIRES(19, a3, ld a1, 8(a0))
  # Mask low: (v[31:0] & t2[63:32]) == t2[31:0]; mask high: (v[63:32] & t2[63:32]) == t2[31:0].
  ARM(0, LD_DATA(5, 4), 0x0000ffff00007788)
  FIRES(20, a0, ld a1, 0(a0))
  NOFIRE(21, ld a1, 8(a0))
  ARM(0, LD_DATA(5, 5), 0xff00000011000000)
  FIRES(22, a0, ld a1, 0(a0))
  NOFIRE(23, ld a1, 8(a0))
  # Store data, 32-bit: the low 32 bits of rs2; the fired store writes nothing.
  ARM(0, ST_DATA(3, 0), 0xcafef00d)
  li    a1, 0xdeadbeefcafef00d
  FIRES(24, a4, sw a1, 0(a4))
  ld    a5, 24(a0)
  CHECK(25, a5, 0)
  NOFIRE(26, sd a1, 0(a4))
  li    a1, 0x12345678
  NOFIRE(27, sw a1, 0(a4))
  ld    a5, 24(a0)
  CHECK(28, a5, 0xdeadbeef12345678)
  # Store data, size 0, a 64-bit store.
  ARM(0, ST_DATA(0, 0), 0x0123456789abcdef)
  li    a1, 0x0123456789abcdef
  FIRES(29, a4, sd a1, 0(a4))
  ld    a5, 24(a0)
  CHECK(30, a5, 0xdeadbeef12345678)
  # Chain on loads: the address of buf + 8 (trigger 0), the value 0x10 (trigger 1).
  ARM_REG(0, MC6 | CHAIN | MMODE | LOAD, a3)
  ARM(1, LD_DATA(5, 0), 0x10)
  FIRES(31, a3, ld a1, 8(a0))
  NOFIRE(32, ld a1, 16(a0))
  NOFIRE(33, ld a1, 0(a0))
  ARM(1, LD_DATA(5, 0), 0x11)
  NOFIRE(34, ld a1, 8(a0))
  # Chain on stores: the address of buf + 24, the value 0x77.
  ARM_REG(0, MC6 | CHAIN | MMODE | STORE, a4)
  ARM(1, ST_DATA(5, 0), 0x77)
  li    a1, 0x77
  FIRES(35, a4, sd a1, 0(a4))
  li    a1, 0x78
  NOFIRE(36, sd a1, 0(a4))
  ld    a5, 24(a0)
  CHECK(37, a5, 0x78)
  li    a1, 0x77
  NOFIRE(38, sd a1, 8(a4))
  DISARM(1)
  DISARM(0)
  # A load data trigger comes after the load's own faults: a misaligned load.
  ARM(0, LD_DATA(0, 0), 0)
  li    s2, 0
  ld    a1, 1(a0)
  CHECK(39, s2, 4)
  # tinfo: version 1 and the types of the selected trigger.
  li    t0, 0
  csrw  tselect, t0
  csrr  a1, tinfo
  CHECK(40, a1, 0x01000040)
  li    t0, 4
  csrw  tselect, t0
  csrr  a1, tinfo
  CHECK(41, a1, 0x01008008)
  DISARM(0)
  # A store data trigger comes before the store's misalignment.
  ARM(0, ST_DATA(0, 0), 0x0123456789abcdef)
  li    a1, 0x0123456789abcdef
  li    s2, 0
  sd    a1, 1(a4)
  CHECK(42, s2, 3)
  DISARM(0)
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:
  nop                            # never reached: the end of the range (inclusive)

  .balign 64
mtrap:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s4, mtval
  addi  t0, s3, 4
  csrw  mepc, t0
  mret

  .section .data
  .balign 64
buf:
  .dword 0x1122334455667788
  .dword 0x0000000000000010
  .dword 0x0000000000000010
  .dword 0
  .dword 0
  .dword 0
TOHOST_BLOCK
