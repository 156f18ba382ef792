# Return-address prediction with a 16-entry return stack (requirements: "16-entry return
# stack"; RISC-V unprivileged specification, "Unconditional Jumps", the return-address stack
# hints: rd link pushes, rs1 link pops, both link and different pops then pushes). A caller
# makes 16 calls of a leaf that calls a second leaf (nesting never deeper than three), then
# exchanges control with a coroutine four times (jal t0 pushes; jalr ra, 0(t0) and
# jalr t0, 0(ra) pop then push; jalr x0, 0(t0) pops), then returns. The sequence runs once to
# train the predictors, then three more times with mhpmcounter3 counting mispredicted
# branches (EV_BR_MISPREDICT): every return's target is on the stack, there is no other
# branch to mispredict, so the bound is exact: zero. The BTB records one control-flow
# instruction of a 16-byte block per way, and bringup-min's BTB has two ways, so no block here
# holds more than two branches (each routine starts a block, a nop follows each call and
# resume): with more in one block the BTB would lose some of them, and a branch that fetch
# does not see is not pushed or popped at prediction, which is the BTB's capacity, not the
# return stack's.
#include "test_macros.h"

  .equ EV_BR_MISPREDICT, 7
  .equ PASSES, 3

  .option norvc
  .section .text.init
  .globl _start
_start:
  li    sp, 0x80100000
  li    t0, EV_BR_MISPREDICT
  csrw  mhpmevent3, t0
  jal   ra, caller
  csrr  s8, mhpmcounter3
  jal   ra, caller
  nop
  jal   ra, caller
  nop
  jal   ra, caller
  csrr  s9, mhpmcounter3
  sub   a0, s9, s8
  CHECK(1, a0, 0)
  CHECK(2, s7, 16 + 4)
  PASS

  .balign 16
caller:
  mv    s0, ra
  li    s7, 0
  .rept 16
  jal   ra, leaf1
  nop
  .endr
  .rept 4
  jal   t0, coroutine
  nop
  jalr  t0, 0(ra)
  nop
  .endr
  mv    ra, s0
  ret

  .balign 16
leaf1:
  mv    s1, ra
  jal   ra, leaf2
  mv    ra, s1
  ret

  .balign 16
leaf2:
  addi  s7, s7, 1
  ret

  # The coroutine: each resume returns to the caller with jalr ra, 0(t0) (pop, push); the
  # caller resumes it with jalr t0, 0(ra) (pop, push); it ends with jalr x0, 0(t0) (pop).
  .balign 16
coroutine:
  addi  s7, s7, 1
  jalr  ra, 0(t0)
  jalr  x0, 0(t0)

  TOHOST_BLOCK
