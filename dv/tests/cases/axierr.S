# Bus errors as access faults: loads, stores and an AMO to the bench's SLVERR window
# (0x0300_0000) and to unmapped addresses the bench answers with DECERR, an instruction fetch
# from the error window, misaligned accesses there (the misaligned trap comes first), and
# normal device and memory accesses around them. The handler records mcause and mtval and
# skips the faulting instruction. On Spike the error window and the gaps are unmapped
# addresses: access faults as well.
#include "test_macros.h"

  .equ SLVERR_BASE, 0x03000000
  .equ DECERR_BASE, 0x04000000
  .equ PLIC_PRIO1,  0x0c000004

/* The instruction (the remaining arguments) must fault with `cause` and mtval = `addr`. */
#define FAULTS(num, cause, addr, ...) \
  li    s2, 0;                         \
  __VA_ARGS__;                         \
  CHECK(num, s2, cause);               \
  li    t0, addr;                      \
  CHECK_REG(num + 50, s3, t0)

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    a0, SLVERR_BASE
  li    a2, DECERR_BASE
  li    a3, 0x60000000
  FAULTS(1, 5, SLVERR_BASE, ld a1, 0(a0))
  FAULTS(2, 5, SLVERR_BASE + 16, lw a1, 16(a0))
  FAULTS(3, 7, SLVERR_BASE + 8, sd a1, 8(a0))
  FAULTS(4, 7, SLVERR_BASE + 3, sb a1, 3(a0))
  FAULTS(5, 7, SLVERR_BASE, amoadd.w a1, a1, (a0))
  FAULTS(6, 5, DECERR_BASE, ld a1, 0(a2))
  FAULTS(7, 7, DECERR_BASE + 4, sw a1, 4(a2))
  FAULTS(8, 5, 0x60000001, lbu a1, 1(a3))
  FAULTS(9, 4, SLVERR_BASE + 2, lw a1, 2(a0))
  FAULTS(10, 6, DECERR_BASE + 1, sh a1, 1(a2))
  # A device register that answers normally.
  li    a4, PLIC_PRIO1
  li    t0, 1
  sw    t0, 0(a4)
  lw    a1, 0(a4)
  CHECK(11, a1, 1)
  # Instruction fetch from the error window: the handler returns to ra.
  li    s4, 1
  li    s2, 0
  auipc ra, 0
  addi  ra, ra, 12
  jr    a0
  li    s4, 0
  CHECK(12, s2, 1)
  li    t0, SLVERR_BASE
  CHECK_REG(13, s3, t0)
  # Memory still answers after the errors.
  la    a5, value
  ld    a1, 0(a5)
  CHECK(14, a1, 0x0123456789abcdef)
  sd    a1, 8(a5)
  ld    a1, 8(a5)
  CHECK(15, a1, 0x0123456789abcdef)
  PASS

  # Handler: s2 = mcause, s3 = mtval; returns to ra for a fetch fault (s4 set), else skips.
  .balign 4
mtrap:
  MTRAP_RECORD_FAULT

  .section .data
  .balign 16
value:
  .dword 0x0123456789abcdef, 0

TOHOST_BLOCK
