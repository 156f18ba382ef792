# Every performance event moves: the eight hpm counters are programmed in eight batches over
# the event numbers 0..63 (doc/registers.rst, "Performance events"), cleared, and read after
# one run of a workload that provokes every documented event; the 64 deltas go to
# wh_hpm_deltas and the bench's counter check compares them with wh_hpm_expect: 0 the event
# counts nothing (EV_NONE, and 60..63, which mhpmevent stores as 0), 1
# the counter must have moved, 2 it must move with grouping on and stay 0 with grouping off
# (pairs formed), 3 it must move with grouping on and is not checked with grouping off (the
# refusal reasons of the detector, which grouping off does not train). EV_MOP_REFUSED is a 2:
# with grouping off decode forms no pairs and refuses none (the register reference's
# CSR_MWHCTL). The program itself does not branch on the counts (Spike's and the model's
# counters do not count events).
#
# The workload: pairs and refusals (a dependent chain; a head whose result an instruction in
# between reads while the tail's other source comes from it: a cycle; a tail whose other
# source is a load: last-arriving; four interleaved chains: pairs across decode groups; a
# head whose only consumer is seven instructions later, at each position of its group
# in turn: a tail beyond the next group, split); stalls, each
# behind a CSR read and run twice (the second time from the instruction cache): a load miss
# at the ROB head with its consumer replayed and the ROB filling behind it, a divide chain
# whose consumers fill the issue queue, one-jump fetch blocks that fill the fetch target
# queue behind a miss, the load queue and the store queue full behind misses;
# store-to-load forwarding and loads to one bank of two lines; a store whose address waits on
# two divides while a younger load to the same bytes executes (an ordering violation; the
# next pass waits on the store set; a fresh copy of the code per batch, so each batch starts
# untrained); random branch directions, indirect-jump targets and returns to another
# address; a load and a store in S-mode after sfence.vma (instruction and data TLB misses,
# page walks) and ECALL back to M; a load of the bench's error window (a bus error, a load
# access fault); a supervisor software interrupt taken in M; a 40 KiB sweep of loads and
# dirtying stores and a second of streaming stores (misses, MSHRs full, prefetches,
# write-backs, AXI beats, store-drain stalls); and a 34 KiB code sweep of jumps (I-cache
# misses and prefetches, BTB misses, decode redirects, fetch bubbles).
#include "test_macros.h"
#include "sv39.h"

  .equ SLVERR_BASE, 0x03000000
  .equ BATCHES, 8
  .equ SWEEP_LINES, 640
  .equ CODE_BLOCKS, 544
  .equ IRQ_SSI, 2

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  ori   t0, t0, 1                # vectored: interrupts at mtrap + 4 x cause
  csrw  mtvec, t0
  PMP_ALLOW_ALL
  li    a1, 0x80000000
  SET_PTE(root, 2, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  SET_SATP(root, 0)
  la    s3, hot
  li    s5, 0xACE1               # LFSR state
  li    s0, 0
batch:
  slli  s1, s0, 3                # first event number of the batch
  addi  t0, s1, 0
  csrw  mhpmevent3, t0
  addi  t0, s1, 1
  csrw  mhpmevent4, t0
  addi  t0, s1, 2
  csrw  mhpmevent5, t0
  addi  t0, s1, 3
  csrw  mhpmevent6, t0
  addi  t0, s1, 4
  csrw  mhpmevent7, t0
  addi  t0, s1, 5
  csrw  mhpmevent8, t0
  addi  t0, s1, 6
  csrw  mhpmevent9, t0
  addi  t0, s1, 7
  csrw  mhpmevent10, t0
  csrw  mhpmcounter3, x0
  csrw  mhpmcounter4, x0
  csrw  mhpmcounter5, x0
  csrw  mhpmcounter6, x0
  csrw  mhpmcounter7, x0
  csrw  mhpmcounter8, x0
  csrw  mhpmcounter9, x0
  csrw  mhpmcounter10, x0
  jal   ra, workload
  la    t1, wh_hpm_deltas
  slli  t2, s1, 3
  add   t1, t1, t2
  csrr  t0, mhpmcounter3
  sd    t0, 0(t1)
  csrr  t0, mhpmcounter4
  sd    t0, 8(t1)
  csrr  t0, mhpmcounter5
  sd    t0, 16(t1)
  csrr  t0, mhpmcounter6
  sd    t0, 24(t1)
  csrr  t0, mhpmcounter7
  sd    t0, 32(t1)
  csrr  t0, mhpmcounter8
  sd    t0, 40(t1)
  csrr  t0, mhpmcounter9
  sd    t0, 48(t1)
  csrr  t0, mhpmcounter10
  sd    t0, 56(t1)
  addi  s0, s0, 1
  li    t0, BATCHES
  blt   s0, t0, batch
  PASS

# ---------------------------------------------------------------------------------------
workload:
  mv    s11, ra
  # Pairs and refusals, four passes (the first trains the MOP pointers).
  li    s6, 4
1:
  .rept 16
  addi  a0, a0, 1
  .endr
  .rept 4
  add   a2, a3, a4
  mul   a5, a2, a3
  add   a6, a2, a5
  .endr
  .rept 4
  add   a2, a3, a4
  ld    a5, 0(s3)
  add   a6, a2, a5
  .endr
  .rept 8
  addi  a0, a0, 1
  addi  a2, a2, 1
  addi  a3, a3, 1
  addi  a4, a4, 1
  .endr
  # A head at each position of a group in turn (nine instructions a block) with its only
  # consumer seven instructions later: with four- or two-wide groups the tail lies beyond
  # the next group for most positions.
  .rept 4
  add   a2, a3, a4
  addi  t1, a3, 1
  addi  t2, a3, 2
  addi  t3, a3, 3
  addi  t4, a3, 4
  addi  t5, a3, 5
  addi  t6, a3, 6
  add   a6, a2, a4
  addi  a0, a0, 1
  .endr
  addi  s6, s6, -1
  bnez  s6, 1b

  # Stalls, each behind a CSR read (which the core renames only into an empty ROB, so no part
  # fills up behind another), in two passes: the second runs from the instruction cache with
  # the jumps in the BTB, so the back end, not fetch, is what fills. The misses at the ROB
  # head use lines of `fresh` once each: two pages per pass, at offsets 0 and 0x6c0, then
  # 0x2c0 and 0xb80 of the next page, which neither a next-line nor a stride prefetch
  # predicts.
  la    s4, fresh
  slli  t0, s0, 14
  add   s4, s4, t0
  li    s6, 2
  mv    a6, s4
5:
  # A miss, its consumer right behind it (replayed), then enough instructions without a
  # destination to fill the ROB.
  csrr  t0, mscratch
  ld    t0, 0(a6)
  add   t1, t0, t0
  .rept 200
  nop
  .endr
  # A divide chain; its consumers fill the issue queue.
  csrr  t0, mscratch
  li    t2, 7
  li    t3, 3
  .rept 8
  div   t2, t2, t3
  .endr
  .rept 100
  add   t4, t2, t3
  .endr
  # A miss, then 80 fetch blocks of one jump each: an FTQ entry lives until its
  # instructions commit, so they fill the FTQ.
  csrr  t0, mscratch
  ld    t0, 0x6c0(a6)
  .balign 16
  .rept 80
  j     6f
  nop
  nop
  nop
6:
  .endr
  # Load queue full behind a miss.
  csrr  t0, mscratch
  li    t0, 4096 + 0x2c0
  add   t0, a6, t0
  ld    t0, 0(t0)
  .rept 70
  ld    t5, 0(s3)
  .endr
  # Store queue full behind a miss.
  csrr  t0, mscratch
  li    t0, 4096 + 0xb80
  add   t0, a6, t0
  ld    t0, 0(t0)
  .rept 30
  sd    t5, 8(s3)
  .endr
  li    t0, 2 * 4096
  add   a6, a6, t0
  addi  s6, s6, -1
  bnez  s6, 5b
  # Store-to-load forwarding; two loads to one bank of two lines.
  .rept 4
  sd    a7, 16(s3)
  ld    t5, 16(s3)
  .endr
  .rept 8
  ld    t5, 0(s3)
  ld    t6, 64(s3)
  .endr

  # Ordering violation, then a load held by its store set: this batch's copy.
  la    t0, ordv_copies
  li    t1, 136
  mul   t1, s0, t1
  add   t0, t0, t1
  jalr  t6, 0(t0)

  # Branch directions from an LFSR (x^16 + x^14 + x^13 + x^11 + 1, Galois form).
  li    t4, 64
  li    t2, 0xB400
2:
  andi  t1, s5, 1
  srli  s5, s5, 1
  beqz  t1, 3f
  xor   s5, s5, t2
3:
  addi  t4, t4, -1
  bnez  t4, 2b
  # Indirect-jump targets from the LFSR.
  li    t4, 32
4:
  andi  t1, s5, 1
  srli  s5, s5, 1
  beqz  t1, 5f
  xor   s5, s5, t2
5:
  la    a6, target_a
  beqz  t1, 6f
  la    a6, target_b
6:
  jalr  x0, 0(a6)
target_a:
  addi  a7, a7, 1
  j     7f
target_b:
  addi  a7, a7, 2
7:
  addi  t4, t4, -1
  bnez  t4, 4b
  # Returns to an address other than the one after the call.
  .rept 8
  jal   ra, return_past
  addi  a7, a7, 1                # skipped
  .endr

  # S-mode: a fetch, a load and a store through empty TLBs, then ECALL back.
  sfence.vma
  ENTER_S(s_code)
s_back:
  # A load access fault from the bench's error window.
  li    t0, SLVERR_BASE
  ld    t5, 0(t0)
  # A supervisor software interrupt, taken in M-mode (not delegated).
  li    t0, IRQ_SSI
  csrs  mie, t0
  csrsi mstatus, 8
  .globl wh_async_begin_irq
wh_async_begin_irq:
  csrs  mip, t0
  nop
  nop
  nop
  nop
  .globl wh_async_end_irq
wh_async_end_irq:
  csrci mstatus, 8
  csrc  mie, t0

  # Data sweep: a load and a store per line of buf_a, eight stores per line of buf_b.
  la    a0, buf_a
  la    a1, buf_b
  li    t4, SWEEP_LINES
8:
  ld    t5, 0(a0)
  sd    t5, 8(a0)
  sd    t5, 0(a1)
  sd    t5, 8(a1)
  sd    t5, 16(a1)
  sd    t5, 24(a1)
  sd    t5, 32(a1)
  sd    t5, 40(a1)
  sd    t5, 48(a1)
  sd    t5, 56(a1)
  addi  a0, a0, 64
  addi  a1, a1, 64
  addi  t4, t4, -1
  bnez  t4, 8b

  # Code sweep.
  jal   s10, code_sweep
  mv    ra, s11
  ret

return_past:
  addi  ra, ra, 4
  ret

s_code:
  ld    t5, 0(s3)
  sd    t5, 24(s3)
  ecall

# ---------------------------------------------------------------------------------------
# Trap vector (vectored mode): exceptions at mtrap, interrupt 1 at mtrap + 4. An ECALL from S
# returns to s_back in M; any other exception skips its instruction.
  .balign 64
mtrap:
  j     m_exception
  .globl wh_async_begin_handler
wh_async_begin_handler:
  j     m_ssi
m_ssi:
  li    gp, IRQ_SSI
  csrc  mip, gp
  mret
  .globl wh_async_end_handler
wh_async_end_handler:
m_exception:
  csrr  gp, mcause
  li    tp, 9
  beq   gp, tp, m_ecall_s
  csrr  gp, mepc
  addi  gp, gp, 4
  csrw  mepc, gp
  mret
m_ecall_s:
  la    gp, s_back
  csrw  mepc, gp
  li    gp, 0x1800
  csrs  mstatus, gp
  mret

# ---------------------------------------------------------------------------------------
# One copy per batch, 136 bytes apart, so the copies' stores and loads differ in the PC bits
# that index the store-set table on both configurations (bits 6:1 and up). The store's
# address is ready only after two divides (1000 / 1000, then 1 / 1); the load is ready at
# once. Three passes: the first with the store to `ordv_far` (the code into the instruction
# cache, no overlap), the second to the load's bytes (a violation, which trains the store
# set), the third the same (the load waits for the store). Returns through t6.
  .balign 128
ordv_copies:
  .rept BATCHES
  li    t4, 3
  la    a6, ordv_far
1:
  li    t2, 1000
  li    t3, 1000
  div   t2, t2, t3
  div   t2, t2, t2
  addi  t2, t2, -1
  add   t2, t2, a6
  sd    t4, 32(t2)
  ld    t5, 32(s3)
  mv    a6, s3
  addi  t4, t4, -1
  bnez  t4, 1b
  jalr  x0, 0(t6)
  .skip 136 - 60                 # the copy is 15 instructions
  .endr

# Code sweep: blocks of 64 bytes, each a jump over one instruction and fourteen more.
  .balign 64
code_sweep:
  .rept CODE_BLOCKS
  j     1f
  nop
1:
  .rept 14
  nop
  .endr
  .endr
  jalr  x0, 0(s10)

  .section .data
  .balign 8
  .globl wh_hpm_deltas
wh_hpm_deltas:
  .zero 64 * 8
  .globl wh_hpm_expect
wh_hpm_expect:
  #     0  1  2  3  4  5  6  7
  .byte 0, 1, 1, 1, 1, 1, 1, 1     # 0..7
  .byte 1, 2, 2, 3, 3, 3, 1, 1     # 8..15
  .byte 1, 1, 1, 1, 1, 1, 1, 1     # 16..23
  .byte 1, 1, 1, 1, 1, 1, 1, 1     # 24..31
  .byte 1, 1, 1, 1, 1, 1, 1, 1     # 32..39
  .byte 1, 1, 1, 1, 1, 1, 1, 1     # 40..47
  .byte 1, 1, 1, 1, 1, 1, 1, 1     # 48..55
  .byte 1, 1, 1, 1, 0, 0, 0, 0     # 56..63
  .balign 64
hot:
  .zero 128
  .balign 64
fresh:
  .zero BATCHES * 4 * 4096
ordv_far:
  .zero 64
  .balign 4096
root:
  .zero 4096
buf_a:
  .zero SWEEP_LINES * 64
buf_b:
  .zero SWEEP_LINES * 64
TOHOST_BLOCK
