# Conditional branches: each condition taken and not taken, signed and unsigned compares at the
# sign boundary, forward and backward targets, a counted loop.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    s0, 0
  li    a0, -1
  li    a1, 1
  beq   a0, a0, 1f
  ori   s0, s0, 1
1:
  bne   a0, a1, 1f
  ori   s0, s0, 2
1:
  blt   a0, a1, 1f
  ori   s0, s0, 4
1:
  bge   a1, a0, 1f
  ori   s0, s0, 8
1:
  bltu  a1, a0, 1f
  ori   s0, s0, 16
1:
  bgeu  a0, a1, 1f
  ori   s0, s0, 32
1:
  CHECK(1, s0, 0)
  # Not taken forms.
  beq   a0, a1, 9f
  bne   a0, a0, 9f
  blt   a1, a0, 9f
  bge   a0, a1, 9f
  bltu  a0, a1, 9f
  bgeu  a1, a0, 9f
  # Backward loop.
  li    a2, 10
  li    a3, 0
2:
  add   a3, a3, a2
  addi  a2, a2, -1
  bnez  a2, 2b
  CHECK(2, a3, 55)
  # A data-dependent pattern the predictor cannot learn quickly.
  li    a2, 0x5a5a3c3c
  li    a4, 32
  li    a5, 0
3:
  andi  a6, a2, 1
  beqz  a6, 4f
  addi  a5, a5, 1
4:
  srli  a2, a2, 1
  addi  a4, a4, -1
  bnez  a4, 3b
  CHECK(3, a5, 16)
  PASS
9:
  EXIT_CODE(99)

TOHOST_BLOCK
