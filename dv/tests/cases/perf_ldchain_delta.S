# Performance: L1-hit load-to-use latency with the loop overhead removed. The same pointer
# chase through a 4 KiB ring that stays in the data cache runs twice over 256 iterations: with
# 8 dependent loads per iteration (aux0 = its cycles) and with 16 (cycles). Both runs have the
# same loop overhead (one add and one branch per iteration) and the same call, return and
# counter reads (PERF_BEGIN, PERF_END), and each is warmed by an identical run first, so the difference of the cycles
# over the difference of the loads (units = 2048) is the cycles from one load to the next
# along the chain. Target: 3 cycles from an L1-hit load to its consumer.
# aux1 and aux2 are the scheduler replays (EV_SCHED_REPLAY) and data-cache bank conflicts
# (EV_BANK_CONFLICT) of the long run, to show what lengthens the chain.
#include "test_macros.h"

#define EV_SCHED_REPLAY 19
#define EV_BANK_CONFLICT 24

#define LD8 \
  ld    a0, 0(a0); ld a0, 0(a0); ld a0, 0(a0); ld a0, 0(a0); \
  ld    a0, 0(a0); ld a0, 0(a0); ld a0, 0(a0); ld a0, 0(a0)

  .section .text.init
  .globl _start
_start:
  # Ring of 64 entries, stride 64 bytes (one line each), each pointing at the next.
  la    a0, ring
  li    a1, 63
  mv    a2, a0
1:
  addi  a3, a2, 64
  sd    a3, 0(a2)
  mv    a2, a3
  addi  a1, a1, -1
  bnez  a1, 1b
  sd    a0, 0(a2)
  # Short run, 256 x 8 loads, after an identical warm run (caches and predictor).
  li    a1, 256
  call  chain8
  # Measured with the same PERF_BEGIN and PERF_END as the long run, so that the counter reads
  # (which do not wait for older instructions, nor hold younger ones) overlap both runs alike.
  la    a0, ring
  li    a1, 256
  PERF_BEGIN
  call  chain8
  PERF_END(2048)
  ld    s7, 0(t4)
  # Warm run of the long loop.
  la    a0, ring
  li    a1, 256
  call  chain16
  # Long run: 256 x 16 loads, the measured region.
  li    t0, EV_SCHED_REPLAY
  csrw  mhpmevent5, t0
  li    t0, EV_BANK_CONFLICT
  csrw  mhpmevent6, t0
  la    a0, ring
  li    a1, 256
  csrr  s5, mhpmcounter5
  csrr  s6, mhpmcounter6
  PERF_BEGIN
  call  chain16
  PERF_END(2048)
  csrr  t0, mhpmcounter5
  csrr  t1, mhpmcounter6
  sub   t0, t0, s5
  sub   t1, t1, s6
  la    t4, wh_perf
  sd    s7, 40(t4)
  sd    t0, 48(t4)
  sd    t1, 56(t4)
  # 4096 steps around a 64-entry ring end where they started.
  la    a2, ring
  sub   a2, a0, a2
  CHECK(1, a2, 0)
  PASS

  .balign 64
chain8:
1:
  LD8
  addi  a1, a1, -1
  bnez  a1, 1b
  ret

  .balign 64
chain16:
1:
  LD8
  LD8
  addi  a1, a1, -1
  bnez  a1, 1b
  ret

WH_PERF_BLOCK
  .section .data
  .balign 4096
ring:
  .zero 4096
TOHOST_BLOCK
