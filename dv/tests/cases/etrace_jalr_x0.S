# E-Trace jump classification of JALR with rs1 = x0 ("Efficient Trace for RISC-V", "Jump
# classification"): the target is the immediate alone, so the jump is inferable. JALR x1,
# imm(x0) is an inferable call (itype 9), JALR x0, imm(x0) an inferable jump (11) and
# JALR t1, imm(x0) an other inferable jump (15); JALR x0, 0(t2) stays an uninferable jump (10)
# and JALR x5, 0(t2) an uninferable call (8). The targets -16, -32 and -48 lie at the top of
# the address space, above every physical address: each raises an instruction access fault
# with mtval the target, and the handler continues at s1. The bench's E-Trace checker checks
# the itype of every block against the classification.
#include "test_macros.h"

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    s0, 0
  # Inferable call: ra links.
  la    s1, 1f
  li    s2, -16
  jalr  ra, -16(x0)
1:
  CHECK(1, s0, 1)
  la    t3, 1b
  CHECK_REG(2, ra, t3)
  # Inferable jump.
  la    s1, 2f
  li    s2, -32
  jalr  x0, -32(x0)
  CHECK(3, s0, 100)
2:
  CHECK(4, s0, 2)
  # Other inferable jump: t1 links.
  la    s1, 3f
  li    s2, -48
  jalr  t1, -48(x0)
3:
  CHECK(5, s0, 3)
  la    t3, 3b
  CHECK_REG(6, t1, t3)
  # Uninferable jump and call from a register.
  la    t2, 4f
  jalr  x0, 0(t2)
  CHECK(7, s0, 100)
4:
  la    t2, 6f
  jalr  t0, 0(t2)
5:
  CHECK(8, s0, 100)
6:
  la    t3, 5b
  CHECK_REG(9, t0, t3)
  PASS

# Instruction access fault at the target in s2: resume at s1.
  .balign 4
mtrap:
  csrr  t4, mcause
  CHECK(20, t4, 1)
  csrr  t4, mtval
  CHECK_REG(21, t4, s2)
  addi  s0, s0, 1
  csrw  mepc, s1
  mret

TOHOST_BLOCK
