# Counter writes (privileged specification, "Hardware Performance Monitor"): a value written
# to minstret, mcycle or mhpmcounter3 is what a read soon after returns, plus the few counts
# since the write; a write that is lost, or lost when instructions retire in its cycle, reads
# back a small count instead. Spike's counters differ from the core's: from
# wh_spike_until_begin on only the reference model checks the run (it reads counter values
# from the core), and the program checks the differences.
#include "test_macros.h"

/* Register `reg` minus register `base` must be at most constant `bound` (unsigned). */
#define CHECK_NEAR(num, reg, base, bound) \
  sub   reg, reg, base;                   \
  li    t6, bound;                        \
  bleu  reg, t6, 2004f;                   \
  li    t6, ((num) << 1) | 1;             \
  la    t5, tohost;                       \
  sd    t6, 0(t5);                        \
1004:                                     \
  j     1004b;                            \
2004:

  .section .text.init
  .globl _start
_start:
  li    a2, 0
  li    a3, 0
  .globl wh_spike_until_begin
wh_spike_until_begin:
  li    a0, 0x123456789a
  csrw  minstret, a0
  csrr  a1, minstret
  CHECK_NEAR(1, a1, a0, 8)
  # Written again with other instructions retiring next to the write.
  li    a0, 0x2000000000
  addi  a2, a0, 1
  csrw  minstret, a0
  addi  a2, a2, 1
  addi  a2, a2, 1
  csrr  a1, minstret
  CHECK_NEAR(2, a1, a0, 8)
  li    a0, 0x2468ace0
  csrw  mhpmcounter3, a0
  csrr  a1, mhpmcounter3
  CHECK_NEAR(3, a1, a0, 64)
  li    a0, 0x40000000
  csrw  mcycle, a0
  csrr  a1, mcycle
  CHECK_NEAR(4, a1, a0, 1000)
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:

TOHOST_BLOCK
