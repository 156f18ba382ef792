# CSR accesses with older and younger instructions in flight (Zicsr; privileged specification,
# "Hardware Performance Monitor" and "Machine Scratch Register"). A CSR read or a CSR write
# without side effects follows older long-latency operations and is followed by younger work
# and by consumers of its result. Checked against the specifications' semantics:
#  1. minstret read by an instruction counts the instructions retired before it and not the
#     reading instruction itself, so two reads K instructions apart differ by K; instret, its
#     unprivileged alias, likewise; mcycle increases; a write to minstret is done instead of
#     the increment of the writing instruction, so a read two instructions after it returns
#     the value written plus two.
#  2. A CSR read returns every older CSR write, also one whose source is an older operation
#     still in flight and one made by the instruction just before it.
#  3. Interrupts (the bench's interrupt mailbox, delays sweeping 1..61 cycles) land on a loop
#     of CSR reads and writes of sscratch and of minstret; an interrupt taken at a CSR access
#     (cover point CovIrqAtCsr) must leave no trace of it: the access runs again after the
#     handler, and the values sscratch takes stay the program's.
#  4. Data-dependent, unpredictable branches with a CSR access on both paths, right after the
#     branch (cover point CovCsrAfterMispredict): a CSR write on the wrong path must never take
#     effect. The expected sscratch value is kept in a register and compared at each read.
# Cover point CovCsrInFlight: a CSR access dispatched behind an older instruction of its group.
#include "test_macros.h"
#include "irq_sweep.h"

  .equ IRQ_ITERATIONS, 1500
  .equ BR_ITERATIONS, 600
  .equ SCRATCH0, 0x5000

  .option norvc
  REQUIRE_COVER(CovCsrInFlight)
  REQUIRE_COVER(CovIrqAtCsr)
  REQUIRE_COVER(CovCsrAfterMispredict)
  .section .text.init
  .globl _start
_start:
  li    s1, 1000003
  li    s2, 7

  # ---- 1. Counters ----------------------------------------------------------------------
  # Two minstret reads with four instructions between them, behind two divides.
  divu  t1, s1, s2
  divu  t1, t1, s2
  csrr  a0, minstret
  addi  a1, a0, 0
  add   t2, s1, s2
  xor   t3, t2, s1
  add   t4, t3, t1
  csrr  a2, minstret
  sub   a3, a2, a1
  CHECK(1, a3, 5)
  # The same with instret (user alias) right behind a load of a line not yet cached.
  la    t5, cold_line
  ld    t6, 0(t5)
  rdinstret a0
  add   t2, t6, s1
  rdinstret a2
  sub   a3, a2, a0
  CHECK(2, a3, 2)
  # mcycle increases across a divide.
  csrr  s3, mcycle
  divu  t1, s1, s2
  add   t2, t1, t1
  csrr  s4, mcycle
  bltu  s3, s4, 1f
  EXIT_CODE(3)
1:
  # A write to minstret replaces the writing instruction's increment.
  li    t0, 1000
  divu  t1, s1, s2
  csrw  minstret, t0
  nop
  nop
  csrr  a0, minstret
  CHECK(4, a0, 1002)

  # ---- 2. Reads of older writes ----------------------------------------------------------
  divu  t1, s1, s2
  csrw  sscratch, t1
  csrr  a4, sscratch
  sub   a5, a4, t1
  CHECK(5, a5, 0)
  csrrw a6, sscratch, s2
  CHECK_REG(6, a6, t1)
  csrr  a7, sscratch
  CHECK(7, a7, 7)
  csrrsi a6, sscratch, 0x18
  csrrci a7, sscratch, 0x3
  CHECK(8, a6, 7)
  CHECK(9, a7, 0x1f)
  csrr  a7, sscratch
  CHECK(10, a7, 0x1c)

  # ---- 3. Interrupts landing on CSR accesses ---------------------------------------------
  li    s5, SCRATCH0
  csrw  sscratch, s5
  li    s6, 0
  li    s7, 0
  li    t3, IRQ_ITERATIONS
  IRQ_SWEEP_START(40)
  li    t0, 8
  csrs  mstatus, t0
  .balign 16
irq_loop:
  divu  t1, s1, s2
  csrr  a1, sscratch
  add   s6, s6, a1
  addi  a2, a1, 1
  csrrw a3, sscratch, a2
  xor   s7, s7, a3
  csrr  a4, minstret
  add   t2, t1, a4
  addi  t3, t3, -1
  bnez  t3, irq_loop
  li    t0, 8
  csrc  mstatus, t0
  la    t1, wh_irq_mailbox
  sd    zero, 0(t1)
  # sscratch took SCRATCH0 + i in iteration i: s6 is their sum, s7 their XOR, and sscratch
  # ends at SCRATCH0 + IRQ_ITERATIONS.
  la    t0, expect
  ld    t1, 0(t0)
  CHECK_REG(11, s6, t1)
  ld    t1, 8(t0)
  CHECK_REG(12, s7, t1)
  csrr  a1, sscratch
  li    t1, SCRATCH0 + IRQ_ITERATIONS
  CHECK_REG(13, a1, t1)

  # ---- 4. CSR accesses on both paths of unpredictable branches ---------------------------
  # s9: 16-bit Galois LFSR; s8: the value sscratch must hold. The branch depends on a divide
  # of the LFSR state, so it resolves late, while the CSR accesses after it wait.
  li    s9, 0xACE1
  li    s8, 0x77
  csrw  sscratch, s8
  li    s10, 0
  li    t3, BR_ITERATIONS
br_loop:
  andi  t0, s9, 1
  srli  s9, s9, 1
  beqz  t0, 1f
  li    t1, 0xB400
  xor   s9, s9, t1
1:
  divu  t2, s9, s2
  andi  t2, t2, 1
  beqz  t2, 2f
  csrrw a1, sscratch, s9
  bne   a1, s8, br_fail
  mv    s8, s9
  addi  s10, s10, 1
  j     3f
2:
  csrr  a1, sscratch
  bne   a1, s8, br_fail
3:
  csrr  a2, sscratch
  bne   a2, s8, br_fail
  addi  t3, t3, -1
  bnez  t3, br_loop
  # Both paths were taken many times.
  li    t1, BR_ITERATIONS / 4
  bltu  s10, t1, br_fail
  li    t1, BR_ITERATIONS * 3 / 4
  bgeu  s10, t1, br_fail
  PASS
br_fail:
  EXIT_CODE(14)

  IRQ_SWEEP_HANDLER

  .section .data
  IRQ_SWEEP_DATA
  # Sum and XOR of SCRATCH0 + i over the loop, computed by the assembler.
expect:
  .set i, 0
  .set acc, 0
  .set xacc, 0
  .rept IRQ_ITERATIONS
  .set acc, acc + SCRATCH0 + i
  .set xacc, xacc ^ (SCRATCH0 + i)
  .set i, i + 1
  .endr
  .dword acc
  .dword xacc
  .balign 64
cold_line:
  .dword 0x1234

TOHOST_BLOCK
