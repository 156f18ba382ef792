# Debug-region stores beside write-back responses (debug unit page, "Debug memory region":
# data0 at DebugBase + 0x388 is written and read by the hart; "Routers": the region's B
# response waits while the bus interface unit answers the same port). Machine-mode code
# dirties lines of one cache set, so that each next store evicts a dirty line and its
# write-back's B response comes back on the data cache's port, then after a delay that sweeps
# 0 to ITERATIONS cycles stores the iteration number to data0 and orders it with a fence
# (the fence waits for the store's response). A region response that is dropped when the
# write-back's response arrives in its cycle leaves the store without a response: the fence
# never completes (the bench's watchdog). data0 is not read back: no debugger has set
# dmcontrol.dmactive, so the debug module is held in reset and keeps its data registers at 0
# (RISC-V External Debug Support 0.13.2, "Debug Module Control"). The bench's memory answers
# after AXI_LATENCY cycles. Spike maps its own
# debug module at the region: from wh_spike_until_begin on only the reference model checks
# the run.
#include "test_macros.h"

  .equ ITERATIONS, 240
  .equ SET_LINES, 9             # one more line than the ways of vision-host's data cache
  .equ SET_STRIDE, 4096         # a multiple of every shipped configuration's way size
  .equ DATA0, 0x388             # offset from DebugBase, which is 0

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    s0, wb_area
  li    s1, 0                   # iteration, also the delay and the value stored
  li    s2, ITERATIONS
  li    s3, 0                   # next line of the set
  li    s4, SET_LINES
  li    s5, SET_STRIDE
  .globl wh_spike_until_begin
wh_spike_until_begin:
1:
  # Three stores to the next lines of the set: each misses and evicts a dirty line.
  li    t2, 3
2:
  mul   t0, s3, s5
  add   t0, t0, s0
  sd    s1, 0(t0)
  addi  s3, s3, 1
  bltu  s3, s4, 3f
  li    s3, 0
3:
  addi  t2, t2, -1
  bnez  t2, 2b
  # The delay, then the region store.
  mv    t1, s1
4:
  addi  t1, t1, -1
  bgez  t1, 4b
  sd    s1, DATA0(zero)
  fence
  addi  s1, s1, 1
  bltu  s1, s2, 1b
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:

  .bss
  .balign 4096
wb_area:
  .space SET_LINES * SET_STRIDE

TOHOST_BLOCK
