# Corner case: an interrupt taken between the retirement of a pair's head and its tail.
# A loop of 16-byte groups of pairs (single-cycle heads with a dependent ALU or branch tail)
# runs with the machine external interrupt enabled. The interrupt comes from the bench mailbox
# (wh_irq_mailbox): the handler lowers the line and raises it again after a delay that
# sweeps 1..61 cycles, so over the run the interrupt lands on every position of the loop,
# including between a head and its tail (the cover point tells whether the core took one
# there). The handler lies in wh_async_begin..wh_async_end and leaves every register and
# every location the loop uses unchanged, so the loop's results are the same wherever the
# interrupts land: Spike, which never takes them, checks the loop, and the reference model
# checks every handler instruction on the core.
#include "test_macros.h"
#include "irq_sweep.h"

  .equ ITERATIONS, 3000

  .option norvc
  REQUIRE_COVER(CovIrqPairSplit)
  .section .text.init
  .globl _start
_start:
  li    s1, 3
  li    s2, 0x55
  li    s3, 7
  li    s4, 0x1234
  li    s5, 1
  li    a0, 0
  li    t3, ITERATIONS
  # First interrupt 40 cycles from now; then enable.
  IRQ_SWEEP_START(40)
  li    t0, 8
  csrs  mstatus, t0
  .balign 16
loop:
  add   a1, a0, s1
  xor   a2, a1, s2
  add   a3, a2, s3
  sub   a4, a3, s4
  add   a0, a4, s5
  slli  a5, a0, 1
  or    a6, a5, s2
  add   s6, s6, a6
  addi  t3, t3, -1
  bnez  t3, loop
  li    t0, 8
  csrc  mstatus, t0
  la    t1, wh_irq_mailbox
  sd    zero, 0(t1)
  la    t0, expect
  ld    t0, 0(t0)
  CHECK_REG(1, s6, t0)
  PASS

  IRQ_SWEEP_HANDLER

  .section .data
  IRQ_SWEEP_DATA
  # The loop's sum, computed by the assembler.
expect:
  .set x, 0
  .set acc, 0
  .rept ITERATIONS
  .set x, ((((x + 3) ^ 0x55) + 7) - 0x1234) + 1
  .set acc, acc + ((x << 1) | 0x55)
  .endr
  .dword acc

TOHOST_BLOCK
