# Single step through the debug module (RISC-V External Debug Support 0.13.2, "Single
# Step"): the program waits in phase 1 while the bench's debugger (wh_debug_step_test) steps
# the code below, which the program itself never runs: a dependent pair of single-cycle adds,
# an ECALL, an add stepped with a machine software interrupt pending (stepie 0 and 1), and a
# loop of a long divide and a dependent pair (while the divide is stepped, the front end runs
# ahead through the loop, trains the pair's MOP pointer and forms the pair in later
# iterations). The trap handler skips the trapping instruction and clears msip. Spike:
# compared up to the first debug-mode entry.
#include "test_macros.h"
#include "debug_macros.h"

  .equ MSIP, 0x02000000

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mhandler
  csrw  mtvec, t0
  li    s11, 0
  li    a0, 5
  li    t4, 0x7fffffffffffffff
  li    t5, 3
  DBG_PHASE(1)
  REQUIRE_COVER(DebugStepTrap)
  REQUIRE_COVER(DebugStepIrqMasked)
  REQUIRE_COVER(CovDebugStepPairSplit)
  PASS

  .globl step_pair_head, step_pair_tail, step_pair_end, step_ecall, step_irq
  .balign 16
step_pair_head:
  addi  a0, a0, 1
step_pair_tail:
  addi  a1, a0, 2
step_pair_end:
  nop
  nop
step_ecall:
  ecall
  nop
step_irq:
  addi  a2, a2, 1
  nop
  nop

  .globl step_div_loop
  .balign 16
step_div_loop:
  div   t3, t4, t5
  addi  a3, a3, 1
  addi  a4, a3, 2
  j     step_div_loop

  .balign 64
mhandler:
  csrr  t0, mcause
  bltz  t0, 1f
  SKIP_MRET
1:
  li    t0, MSIP
  sw    zero, 0(t0)
  mret

TOHOST_BLOCK
