# The debug module's region (0x0-0xFFF: flags, program buffer, data registers, debug ROM)
# outside debug mode: every access from M-mode takes an access fault with mtval = the
# address (integration guide, "Memory map"; RISC-V External Debug Support 0.13.2, the
# debug-mode-only resources; Spike refuses these accesses outside debug mode alike): loads
# and stores at 0x100 and 0x388, an AMO, and instruction fetches of 0x100 and 0x800 (the
# debug ROM's entry). The device region next to it answers as before.
#include "test_macros.h"

  .equ PLIC_PRIO1, 0x0c000004

/* The instruction (the remaining arguments) must fault with `cause` and mtval = `addr`. */
#define FAULTS(num, cause, addr, ...) \
  li    s2, 0;                         \
  __VA_ARGS__;                         \
  CHECK(num, s2, cause);               \
  li    t0, addr;                      \
  CHECK_REG(num + 50, s3, t0)

/* A jump to `addr` must take an instruction access fault with mtval = `addr`. */
#define FETCH_FAULTS(num, addr)        \
  li    s4, 1;                         \
  li    s2, 0;                         \
  li    a5, addr;                      \
  auipc ra, 0;                         \
  addi  ra, ra, 12;                    \
  jr    a5;                            \
  li    s4, 0;                         \
  CHECK(num, s2, 1);                   \
  CHECK_REG(num + 50, s3, a5)

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    s4, 0
  li    a0, 0x100
  li    a2, 0x388
  li    a1, 0x55
  FAULTS(1, 5, 0x100, ld a3, 0(a0))
  FAULTS(2, 5, 0x388, lw a3, 0(a2))
  FAULTS(3, 7, 0x388, sd a1, 0(a2))
  FAULTS(4, 7, 0x100, sb a1, 0(a0))
  FAULTS(5, 7, 0x100, amoadd.w a3, a1, (a0))
  FAULTS(6, 5, 0x38c, lbu a3, 4(a2))
  FETCH_FAULTS(7, 0x100)
  FETCH_FAULTS(8, 0x800)
  FETCH_FAULTS(9, 0x388)
  # A device register that answers normally.
  li    a4, PLIC_PRIO1
  li    t0, 1
  sw    t0, 0(a4)
  lw    a3, 0(a4)
  CHECK(10, a3, 1)
  PASS

  # Handler: s2 = mcause, s3 = mtval; returns to ra for a fetch fault (s4 set), else skips.
  .balign 4
mtrap:
  MTRAP_RECORD_FAULT

TOHOST_BLOCK
