# Branch checkpoints reused while older work is still in flight (architecture document,
# "Branch masks": a checkpoint number is reused only after the broadcast that cleared it, and
# every holder of an operation clears the bit of a branch resolved as predicted, in the cycle
# of the broadcast). Each iteration renames a branch B1 that resolves at once as predicted,
# then a long operation X that B1's bit marks (a divide, or a load that misses the data
# cache), then three more predicted branches, then a branch B2 on a pseudo-random bit that
# mispredicts about half the time. By the time B2 is renamed B1 has resolved and its
# checkpoint is free again; with lowest-free allocation B2 takes it (the first free number
# at both configurations, four or sixteen checkpoints). X is older than B2 and must survive
# B2's kill: a holder (the divider, a pipeline register, the load queue, an MSHR's waiting
# load) that kept B1's bit in X's mask would kill X with B2, and the ROB would wait on X for
# ever (the bench's cycle watchdog ends the run). The results of X feed a running sum that
# the model and Spike compare at every retirement, and the final sums are checked here.
#include "test_macros.h"

#define ITERATIONS 64

  .section .text.init
  .globl _start
_start:
  li    s0, ITERATIONS
  li    s1, 1                 # B1 and the padding branches: always taken
  li    s2, 0                 # count of B2 taken
  li    s3, 0                 # sum of the divides' consumers
  li    s4, 0                 # sum of the loads' consumers
  li    s5, 0xace1            # 16-bit Galois LFSR: B2's direction
  li    a1, -1
  srli  a1, a1, 1             # dividend
  li    a2, 3
  la    s6, buffer            # the loads walk the buffer a line apart: every one misses

loop:
  # X1: a divide marked by B1's bit.
  bnez  s1, 1f                # B1
  j     fail
1:
  div   a0, a1, a2            # X1, up to 66 cycles
  addi  a3, a0, 1
  bnez  s1, 2f
  j     fail
2:
  bnez  s1, 3f
  j     fail
3:
  bnez  s1, 4f
  j     fail
4:
  # LFSR step, then B2 on its low bit.
  andi  t1, s5, 1
  srli  s5, s5, 1
  beqz  t1, 5f
  li    t2, 0xb400
  xor   s5, s5, t2
5:
  andi  t1, s5, 1
  beqz  t1, 6f                # B2: mispredicts often; takes B1's checkpoint
  addi  s2, s2, 1
6:
  add   s3, s3, a3
  # X2: a load that misses, marked by B3's bit, then B4 on the next LFSR bit.
  bnez  s1, 7f                # B3
  j     fail
7:
  ld    a4, 0(s6)             # X2: a new line every iteration
  addi  a5, a4, 7
  bnez  s1, 8f
  j     fail
8:
  bnez  s1, 9f
  j     fail
9:
  bnez  s1, 10f
  j     fail
10:
  srli  t1, s5, 3
  andi  t1, t1, 1
  beqz  t1, 11f               # B4: mispredicts often; takes B3's checkpoint
  addi  s2, s2, 1
11:
  add   s4, s4, a5
  addi  s6, s6, 64
  addi  a1, a1, -5            # the next dividend
  addi  s0, s0, -1
  bnez  s0, loop

  # Expected sums, computed again without branches in flight: the divides and the loads in
  # program order, one at a time.
  li    s0, ITERATIONS
  li    a1, -1
  srli  a1, a1, 1
  li    t3, 0
  li    t4, 0
  la    s6, buffer
12:
  div   a0, a1, a2
  addi  a0, a0, 1
  add   t3, t3, a0
  ld    a4, 0(s6)
  addi  a4, a4, 7
  add   t4, t4, a4
  addi  s6, s6, 64
  addi  a1, a1, -5
  addi  s0, s0, -1
  bnez  s0, 12b
  CHECK_REG(1, s3, t3)
  CHECK_REG(2, s4, t4)
  PASS

fail:
  EXIT_CODE(3)

  .data
  .balign 64
buffer:
  .set k, 0
  .rept ITERATIONS * 8
  .dword 0x1000 + k
  .set k, k + 1
  .endr

TOHOST_BLOCK
