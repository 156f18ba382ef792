# Store-set learning (Chrysos and Emer, "Memory Dependence Prediction using Store Sets"): a
# load that violated against a store is held for that store once the predictor has put both
# instruction addresses into one store set. The same store and load (one subroutine, so the
# same instruction addresses every time) run first alone: the store's address comes late
# through a divide, the load reads first and violates (at most one violation counted). Then
# they run 16 more times in a loop: every load must now wait for its store's address
# (EV_STORESET_WAIT) and no violation may be counted. Every load returns the value its store
# wrote. Then a second pair at other instruction addresses, a load to another address than
# its store's, runs 16 times: no violation, so no set forms, and the load is never held:
# no violation and no store-set wait counted. Cover points (the bench, on the core): at least
# one violation and at least 16 store-set waits. The predictor clears its tables after reset
# (one SSIT entry a cycle, 1024 at vision-host) and drops a training that comes during the
# clear (doc/units/lsu.rst), so the program first runs a loop of 1024 iterations, at least
# one cycle each (a taken branch each), before the first violation.
#include "test_macros.h"
#include "mem_test.h"

#define LOOPS 16

  .option norvc
  REQUIRE_COVER_N(CovOrderViolation, 1)
  REQUIRE_COVER_N(CovStoreSetWait, LOOPS)
  .section .text.init
  .globl _start
_start:
  li    t0, EV_ORDER_VIOLATION
  csrw  mhpmevent3, t0
  li    t0, EV_STORESET_WAIT
  csrw  mhpmevent4, t0
  LATE_INIT
  la    a0, slot
  sd    zero, 0(a0)
  sd    zero, 64(a0)
  fence rw, rw
  ld    t0, 0(a0)
  ld    t0, 64(a0)
  li    a2, 1
  li    s7, 0
  # Past the predictor's clear after reset.
  li    t1, 1024
3:
  addi  t1, t1, -1
  bnez  t1, 3b
  # First run: the violation that trains the predictor.
  csrr  s0, mhpmcounter3
  call  dep_pair
  csrr  s1, mhpmcounter3
  sub   s1, s1, s0
  CHECK_LE(1, s1, 1)
  CHECK(2, a1, 1)
  # Trained: 16 runs, each load held until its store's address is known.
  csrr  s0, mhpmcounter3
  csrr  s2, mhpmcounter4
  li    s8, LOOPS
1:
  call  dep_pair
  addi  s8, s8, -1
  bnez  s8, 1b
  csrr  s1, mhpmcounter3
  csrr  s3, mhpmcounter4
  sub   s1, s1, s0
  CHECK_LE(3, s1, 0)
  # Values 1..17 were stored and each loaded back: the sum is 17 x 18 / 2.
  CHECK(4, s7, 153)
  CHECK(5, a1, 17)
  # A pair without a dependence: never trained, never held.
  csrr  s0, mhpmcounter3
  csrr  s2, mhpmcounter4
  li    s8, LOOPS
2:
  call  indep_pair
  addi  s8, s8, -1
  bnez  s8, 2b
  csrr  s1, mhpmcounter3
  csrr  s3, mhpmcounter4
  sub   s1, s1, s0
  sub   s3, s3, s2
  CHECK_LE(6, s1, 0)
  CHECK_LE(7, s3, 0)
  # The independent loads read the other doubleword, never stored: 0.
  CHECK(8, a1, 0)
  ld    t0, 0(a0)
  # The independent stores wrote 18 (a2 after the dependent runs).
  CHECK(9, t0, 18)
  PASS

# Store a2 to slot (address late), load it back at once; s7 += the loaded value, a2 += 1.
  .balign 64
dep_pair:
  LATE_ADDR(t0, a0)
  sd    a2, 0(t0)
  ld    a1, 0(a0)
  add   s7, s7, a1
  addi  a2, a2, 1
  ret

# Store a2 to slot (address late), load slot + 64 at once.
  .balign 64
indep_pair:
  LATE_ADDR(t0, a0)
  sd    a2, 0(t0)
  ld    a1, 64(a0)
  ret

  .section .data
  .balign 64
slot:
  .zero 128

TOHOST_BLOCK
