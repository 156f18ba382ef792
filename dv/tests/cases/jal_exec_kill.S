# A JAL that only the branch unit can correct (RISC-V unprivileged specification,
# "Unconditional Jumps": rd = pc + 4, jump to pc + offset). Decode checks a predicted JAL
# target in bits 20..1 only and requires bits 63..21 of the prediction to equal those of the
# pc (decode unit, "Decode redirect"), so a stale prediction that is wrong only in bits 63..21
# is left to execute. The instruction at stale_jal is first a JALR to near_t (0x8000_0800),
# run three times so that the predictor holds that target; it is then rewritten (store,
# fence.i) into a JAL to far_t (0x8020_0800, across the 2 MiB boundary, with the bits 20..1 of
# near_t) and run once. The JAL is corrected when it executes, with older conditional
# branches waiting on a chain of divides and register writes in flight between them and the
# JAL: the recovery must restore the JAL's own checkpoint, so s1, s2, s4 and the JAL's ra
# keep their values at far_t. Three rounds, retrained each time; the run fails unless the
# core killed on a JAL at least once (cover point CovJalKill).
#include "test_macros.h"

  .equ ROUNDS, 3
  .equ TRAIN_RUNS, 3

/* Eight writes of s4 (= 8) after the branches, so that the writes checked at the target
   are renamed in later groups than the branches. */
#define PAD_WRITES               \
  addi  s4, zero, 1;             \
  addi  s4, s4, 1;               \
  addi  s4, s4, 1;               \
  addi  s4, s4, 1;               \
  addi  s4, s4, 1;               \
  addi  s4, s4, 1;               \
  addi  s4, s4, 1;               \
  addi  s4, s4, 1;

  .option norvc
  REQUIRE_COVER(CovJalKill)
  .section .text.init
  .globl _start
_start:
  # s5 = the JALR word at stale_jal; s6 = jal ra, far_t at stale_jal (J-type:
  # imm[20|10:1|11|19:12], rd, opcode).
  la    t0, stale_jal
  lwu   s5, 0(t0)
  la    t1, far_t
  sub   t2, t1, t0
  srli  t3, t2, 20
  andi  t3, t3, 1
  slli  s6, t3, 31
  srli  t3, t2, 1
  andi  t3, t3, 0x3ff
  slli  t3, t3, 21
  or    s6, s6, t3
  srli  t3, t2, 11
  andi  t3, t3, 1
  slli  t3, t3, 20
  or    s6, s6, t3
  srli  t3, t2, 12
  andi  t3, t3, 0xff
  slli  t3, t3, 12
  or    s6, s6, t3
  ori   s6, s6, 0xef
  li    s7, ROUNDS
round:
  # The JALR again, trained on near_t.
  la    t0, stale_jal
  sw    s5, 0(t0)
  fence.i
  la    t3, near_t
  li    s3, TRAIN_RUNS
1:
  la    s11, 2f
  la    t0, jal_case
  jr    t0
2:
  addi  s3, s3, -1
  bnez  s3, 1b
  # The JAL to far_t, run once.
  la    t0, stale_jal
  sw    s6, 0(t0)
  fence.i
  li    s1, 0
  li    s2, 0
  li    s4, 0
  la    s11, 3f
  la    t0, jal_case
  jr    t0
3:
  addi  s7, s7, -1
  bnez  s7, round
  PASS

  # 0x8000_0800: the JALR's target; bits 20..1 equal those of far_t.
  .org 0x800
near_t:
  jr    s11

  .section .farcode, "ax"
  .org 0xa00
  # 0x801F_FA00, before the boundary: divides, branches on them, writes, then stale_jal.
jal_case:
  li    t2, -1
  srli  t2, t2, 1
  li    t1, 3
  div   t2, t2, t1
  div   t2, t2, t1
  div   t2, t2, t1
  div   t2, t2, t1
  beqz  t2, jal_fail
  bltz  t2, jal_fail
  PAD_WRITES
  li    s1, 300
  li    s2, 400
  # Until rewritten: jalr ra, 0(t3).
stale_jal:
  jalr  ra, 0(t3)
stale_ret:
  j     jal_fail
jal_fail:
  EXIT_CODE(10)

  .org 0x1800
  # 0x8020_0800, after the boundary.
far_t:
  CHECK(1, s1, 300)
  CHECK(2, s2, 400)
  CHECK(3, s4, 8)
  la    t0, stale_ret
  CHECK_REG(4, ra, t0)
  jr    s11

  TOHOST_BLOCK
