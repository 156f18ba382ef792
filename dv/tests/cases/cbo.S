# Cache-block operations ("Cache Management Operation" extensions: Zicbom, Zicboz, Zicbop;
# 64-byte blocks) and the Svpbmt memory types they serve, from the specifications:
#  M-mode (physical addresses, menvcfg = 0: M-mode is never stopped by the enables):
#   cbo.clean and cbo.flush keep the data of a dirty and of a clean block; cbo.inval of a
#   block whose data are in memory keeps them; of a dirty block it may expose the older data
#   in memory (either value is accepted); cbo.zero zeroes exactly the aligned 64-byte block
#   of an unaligned address, on a dirty, a clean and an uncached block; the Zicbop prefetch
#   hints never trap, even on an address without memory.
#  S-mode (Sv39, menvcfg PBMTE, CBIE = 11, CBCFE, CBZE; Svade): one page mapped twice, as
#   PMA (cacheable) and NC (Svpbmt, non-cacheable): after cbo.clean and cbo.flush a store
#   through the PMA mapping is visible through the NC one (the data reached memory); after a
#   store through NC, cbo.inval makes it visible through PMA; cbo.zero then clean shows
#   zeros through NC; an IO mapping reads the same data; with CBIE = 01 cbo.inval performs a
#   flush (a dirty block's data reach memory). Faults: management operations are permitted
#   where a load or a store is (a read-only page: no fault; a page without D: no fault) and
#   raise a store page fault where translation permits nothing (invalid PTE, A clear under
#   Svade, a U page from S without SUM, PBMT 3) and a store access fault where PMP denies
#   the access; cbo.zero needs store permission and A and D. A load through PBMT 3, and
#   through NC with menvcfg.PBMTE clear, is a load page fault.
#  The enables: in S with each of the 12 legal settings of menvcfg's CBIE, CBCFE and CBZE, in
#  U with each of those and each of senvcfg's (144), every operation raises an illegal
#  instruction exactly where the specification's rules say (tval = the encoding).
# Last, after the log comparison with Spike ends (wh_spike_until_begin: Spike reports the
# block's base address in tval), tval of a fault is checked to be rs1 itself, unaligned, and
# the operations are performed through the NC mapping without a fault (the specification:
# management operations ignore a PBMT downgrade to non-cacheable; main memory supports
# cbo.zero).
# The handler records mcause in s2 and mtval in s4 and skips the instruction; an ECALL from
# S or U returns to M at the address in s9.
#include "test_macros.h"
#include "sv39.h"

  .option arch, +zicbom, +zicboz, +zicbop

  .equ ENV_CBIE_FLUSH, 0x10
  .equ ENV_CBIE_INVAL, 0x30
  .equ ENV_CBCFE, 0x40
  .equ ENV_CBZE, 0x80
  .equ ENV_ALL, 0xF0
  .equ PBMT_NC, 1
  .equ PBMT_IO, 2
  .equ PBMT_RSV, 3
  .equ VA_LOW, 0x40000000
  .equ VA_RW, 0x40000000
  .equ VA_NC, 0x40001000
  .equ VA_RO, 0x40002000
  .equ VA_INV, 0x40003000
  .equ VA_PMP, 0x40004000
  .equ VA_NOA, 0x40005000
  .equ VA_NOD, 0x40006000
  .equ VA_U, 0x40007000
  .equ VA_RSV, 0x40008000
  .equ VA_IO, 0x40009000
  .equ U_ALIAS, 0x40000000       # the U-mode gigapage at 0xC000_0000 maps 0x8000_0000
  .equ NO_MEMORY, 0x60000000
  .equ ENC_CBO_ZERO_A0, 0x0045200f
  .equ SSTATUS_SUM, 0x40000

/* l0[index] = PTE(label, flags) with PBMT `pbmt`. Uses t0, t1, t2. */
#define LOW_PTE(index, label, flags, pbmt) \
  la    t2, label;                          \
  MAKE_PTE(t0, t2, flags);                  \
  li    t1, (pbmt);                         \
  slli  t1, t1, 61;                         \
  or    t0, t0, t1;                         \
  la    t1, l0;                             \
  sd    t0, ((index) * 8)(t1)

#define RW_AD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

/* Enter S or U at `label` (U through the U alias) and come back to the next instruction by
   ECALL. Uses t0, t1. */
#define RUN_S(label)          \
  la    s9, 9f;               \
  ENTER_S(label);             \
9:

#define RUN_U(label)          \
  la    s9, 9f;               \
  li    t0, 0x1800;           \
  csrc  mstatus, t0;          \
  la    t0, label;            \
  li    t1, U_ALIAS;          \
  add   t0, t0, t1;           \
  csrw  mepc, t0;             \
  mret;                       \
9:

/* The operation (the remaining arguments) traps with `cause` and tval = a0. */
#define FAULT(num, cause, ...)  \
  li    s2, 0;                  \
  li    s4, 0;                  \
  __VA_ARGS__;                  \
  CHECK(num, s2, cause);        \
  CHECK_REG(num + 100, s4, a0)

#define NOTRAP(num, ...)        \
  li    s2, 0;                  \
  __VA_ARGS__;                  \
  CHECK(num, s2, 0)

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  # PMP: entry 0 denies every access to pg_pmp below M, entry 1 allows the rest.
  la    t0, pg_pmp
  srli  t0, t0, 2
  ori   t0, t0, 0x1ff
  csrw  pmpaddr0, t0
  li    t0, -1
  csrw  pmpaddr1, t0
  li    t0, 0x1f18
  csrw  pmpcfg0, t0
  # Sv39: 0x8000_0000 as a 1 GiB S page, 0xC000_0000 as its U alias, 4 KiB test pages.
  SV39_KERNEL_AND_LOW(root, l1, l0)
  li    a1, 0x80000000
  SET_PTE(root, 3, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D)
  LOW_PTE(0, pg_rw, RW_AD, 0)
  LOW_PTE(1, pg_rw, RW_AD, PBMT_NC)
  LOW_PTE(2, pg_ro, PTE_V | PTE_R | PTE_A, 0)
  LOW_PTE(4, pg_pmp, RW_AD, 0)
  LOW_PTE(5, pg_rw, PTE_V | PTE_R | PTE_W, 0)
  LOW_PTE(6, pg_rw, PTE_V | PTE_R | PTE_W | PTE_A, 0)
  LOW_PTE(7, pg_u, RW_AD | PTE_U, 0)
  LOW_PTE(8, pg_rw, RW_AD, PBMT_RSV)
  LOW_PTE(9, pg_rw, RW_AD, PBMT_IO)
  SET_SATP(root, 0)
  sfence.vma

  # ---------------------------------------------------------------------------------------
  # M-mode, physical addresses, menvcfg = 0.
  la    a1, mbuf
  # Clean and flush of a dirty block keep its data.
  li    t1, 0x1111
  sd    t1, 0(a1)
  mv    a0, a1
  NOTRAP(1, cbo.clean (a0))
  ld    t2, 0(a1)
  CHECK(2, t2, 0x1111)
  li    t1, 0x2222
  sd    t1, 8(a1)
  NOTRAP(3, cbo.flush (a0))
  ld    t2, 8(a1)
  CHECK(4, t2, 0x2222)
  # The same on the (now clean or absent) block.
  NOTRAP(5, cbo.clean (a0))
  NOTRAP(6, cbo.flush (a0))
  ld    t2, 0(a1)
  CHECK(7, t2, 0x1111)
  # Invalidate of a block whose data are in memory (flushed above): they stay.
  NOTRAP(8, cbo.inval (a0))
  ld    t2, 8(a1)
  CHECK(9, t2, 0x2222)
  # Invalidate of a dirty block: the store may be lost (either value).
  addi  a0, a1, 64
  ld    t2, 64(a1)               # the block's data: 0x3333 (initial)
  li    t1, 0x4444
  sd    t1, 64(a1)
  NOTRAP(10, cbo.inval (a0))
  .globl wh_spike_loose_inval_m
wh_spike_loose_inval_m:
  ld    t2, 64(a1)
  li    t3, 0x3333
  xor   t3, t2, t3
  seqz  t3, t3
  li    t4, 0x4444
  xor   t4, t2, t4
  seqz  t4, t4
  or    t3, t3, t4
  CHECK(11, t3, 1)
  # cbo.zero of an unaligned address zeroes exactly its aligned block: on a dirty block, on a
  # clean one, on one not in the cache.
  la    a2, zbuf
  li    t1, 0x5555
  sd    t1, 64(a2)               # dirty
  addi  a0, a2, 64 + 0x13
  NOTRAP(12, cbo.zero (a0))
  jal   ra, check_zbuf_block1
  ld    t2, 128(a2)
  addi  a0, a2, 128 + 0x3f       # clean (loaded)
  NOTRAP(13, cbo.zero (a0))
  ld    t2, 128(a2)
  CHECK(14, t2, 0)
  ld    t2, 184(a2)
  CHECK(15, t2, 0)
  ld    t2, 192(a2)
  CHECK(16, t2, 0x7777)
  addi  a0, a2, 256 + 8          # never accessed before
  NOTRAP(17, cbo.zero (a0))
  ld    t2, 256(a2)
  CHECK(18, t2, 0)
  ld    t2, 312(a2)
  CHECK(19, t2, 0)
  ld    t2, 248(a2)
  CHECK(20, t2, 0x7777)
  ld    t2, 320(a2)
  CHECK(21, t2, 0x7777)
  # Prefetch hints: no trap, on memory and on an address without memory.
  li    a3, NO_MEMORY
  NOTRAP(22, prefetch.r 0(a1))
  NOTRAP(23, prefetch.w 64(a1))
  NOTRAP(24, prefetch.i 0(a1))
  NOTRAP(25, prefetch.r 0(a3))
  NOTRAP(26, prefetch.w 0(a3))

  # ---------------------------------------------------------------------------------------
  # S-mode: memory types and faults (menvcfg PBMTE, CBIE = 11, CBCFE, CBZE).
  li    t0, 1
  slli  t0, t0, 62
  ori   t0, t0, ENV_ALL
  csrw  menvcfg, t0
  li    a1, VA_RW
  li    a2, VA_NC
  RUN_S(s_types)
  CHECK(27, s3, 0)               # s_types ends with s3 = its first failing check, or 0
  RUN_S(s_faults)
  CHECK(28, s3, 0)
  # CBIE = 01: cbo.inval performs a flush.
  li    t0, 1
  slli  t0, t0, 62
  ori   t0, t0, ENV_CBIE_FLUSH | ENV_CBCFE | ENV_CBZE
  csrw  menvcfg, t0
  RUN_S(s_inval_flush)
  CHECK(29, s3, 0)
  # PBMTE clear: a PTE with PBMT NC is reserved (load page fault).
  csrw  menvcfg, x0
  RUN_S(s_nc_reserved)
  CHECK(30, s3, 0)

  # ---------------------------------------------------------------------------------------
  # The enables: S with each menvcfg setting; U with each menvcfg and senvcfg setting.
  li    a0, VA_RW
  li    s1, 0                    # menvcfg bits 7:4
enables_s:
  andi  t0, s1, 3
  li    t1, 2
  beq   t0, t1, 1f               # CBIE = 10 is reserved
  slli  t0, s1, 4
  csrw  menvcfg, t0
  RUN_S(s_ops)
  mv    a4, s1
  jal   ra, check_ops
  CHECK(31, a6, 0)
1:
  addi  s1, s1, 1
  li    t0, 16
  blt   s1, t0, enables_s
  li    t0, U_ALIAS
  la    a0, pg_rw
  add   a0, a0, t0               # pg_rw through the U alias
  li    s1, 0
enables_u_m:
  andi  t0, s1, 3
  li    t1, 2
  beq   t0, t1, 3f
  slli  t0, s1, 4
  csrw  menvcfg, t0
  li    s10, 0                   # senvcfg bits 7:4
enables_u_s:
  andi  t0, s10, 3
  li    t1, 2
  beq   t0, t1, 2f
  slli  t0, s10, 4
  csrw  senvcfg, t0
  RUN_U(u_ops)
  and   a4, s1, s10              # an operation is enabled when both enables allow it
  # CBIE: 00 in either stops cbo.inval; the combination of the two nonzero values does not.
  andi  t0, s1, 3
  andi  t1, s10, 3
  seqz  t0, t0
  seqz  t1, t1
  or    t0, t0, t1
  andi  a4, a4, 0xc
  bnez  t0, 4f
  ori   a4, a4, 1
4:
  jal   ra, check_ops
  CHECK(32, a6, 0)
2:
  addi  s10, s10, 1
  li    t0, 16
  blt   s10, t0, enables_u_s
3:
  addi  s1, s1, 1
  li    t0, 16
  blt   s1, t0, enables_u_m
  # tval of an illegal cbo.zero is its encoding (S-mode, menvcfg = 0).
  csrw  menvcfg, x0
  li    a0, VA_RW
  RUN_S(s_ops)
  CHECK(33, s5, ENC_CBO_ZERO_A0)

  # ---------------------------------------------------------------------------------------
  # From here on the reference model alone checks the run: tval is rs1 itself.
  li    t0, 1
  slli  t0, t0, 62
  ori   t0, t0, ENV_ALL
  csrw  menvcfg, t0
  .globl wh_spike_until_begin
wh_spike_until_begin:
  RUN_S(s_tval)
  CHECK(34, s3, 0)
  # Last: the operations through the NC mapping ("Cache-block management instructions ignore
  # cacheability attributes ... and any PBMT downgrade"; main memory supports cbo.zero).
  li    a1, VA_RW
  li    a2, VA_NC
  RUN_S(s_nc_ops)
  CHECK(35, s3, 0)
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:
  nop                            # never reached: the end of the range (inclusive)

# ---------------------------------------------------------------------------------------
# check_ops: the causes s_ops and u_ops recorded (s6 zero, s7 clean, s8 flush, s11 inval)
# against the effective enables in a4, laid out as the envcfg bits 7:4 (bit 3 CBZE, bit 2
# CBCFE, bits 1:0 nonzero when cbo.inval is enabled): 0 where enabled, 2 (illegal
# instruction) where not. Returns a6 = 0 when all four agree, else the operation's number
# (1 zero, 2 clean, 3 flush, 4 inval). Uses t0, t1.
check_ops:
  li    a6, 0
  # zero: enabled when bit 3 (CBZE) is set.
  srli  t0, a4, 3
  andi  t0, t0, 1
  li    t1, 2
  beqz  t0, 1f
  li    t1, 0
1:
  beq   s6, t1, 2f
  li    a6, 1
  ret
2:
  # clean and flush: bit 2 (CBCFE).
  srli  t0, a4, 2
  andi  t0, t0, 1
  li    t1, 2
  beqz  t0, 3f
  li    t1, 0
3:
  beq   s7, t1, 4f
  li    a6, 2
  ret
4:
  beq   s8, t1, 5f
  li    a6, 3
  ret
5:
  # inval: bits 1:0 nonzero.
  andi  t0, a4, 3
  li    t1, 2
  beqz  t0, 6f
  li    t1, 0
6:
  beq   s11, t1, 7f
  li    a6, 4
7:
  ret

# cbo.zero of zbuf's second block (dirty before) zeroed it and nothing else.
check_zbuf_block1:
  li    t1, 0
1:
  add   t3, a2, t1
  ld    t2, 64(t3)
  CHECK(40, t2, 0)
  addi  t1, t1, 8
  li    t3, 64
  blt   t1, t3, 1b
  ld    t2, 56(a2)
  CHECK(41, t2, 0x7777)
  ld    t2, 0(a2)
  CHECK(42, t2, 0x7777)
  ld    t2, 128(a2)
  CHECK(43, t2, 0x7777)
  ret

# ---------------------------------------------------------------------------------------
# S-mode and U-mode code; each ends with ECALL. s3 = the first failing check's number.
#define S_CHECK(num, reg, val) \
  li    t6, val;               \
  beq   reg, t6, 2002f;        \
  bnez  s3, 2002f;             \
  li    s3, num;               \
2002:

#define S_FAULT(num, cause, ...) \
  li    s2, 0;                   \
  li    s4, 0;                   \
  __VA_ARGS__;                   \
  S_CHECK(num, s2, cause);       \
  sub   t5, s4, a0;              \
  S_CHECK(num + 100, t5, 0)

#define S_NOTRAP(num, ...)       \
  li    s2, 0;                   \
  __VA_ARGS__;                   \
  S_CHECK(num, s2, 0)

/* The operation traps with `cause` (0: does not trap). */
#define S_EXPECT(num, cause, ...)  \
  .if (cause);                     \
  S_FAULT(num, cause, __VA_ARGS__); \
  .else;                           \
  S_NOTRAP(num, __VA_ARGS__);      \
  .endif

/* clean, flush and inval on a0 trap with `mcause_mgmt`, zero with `mcause_zero` (0: no
   trap). */
#define S_ALL_OPS(num, mcause_mgmt, mcause_zero)    \
  S_EXPECT(num, mcause_mgmt, cbo.clean (a0));       \
  S_EXPECT(num + 1, mcause_mgmt, cbo.flush (a0));   \
  S_EXPECT(num + 2, mcause_mgmt, cbo.inval (a0));   \
  S_EXPECT(num + 3, mcause_zero, cbo.zero (a0))

s_types:
  li    s3, 0
  # Clean: a store through PMA reaches memory (seen through NC).
  li    t1, 0xa1
  sd    t1, 0x100(a1)
  addi  a0, a1, 0x100
  cbo.clean (a0)
  ld    t2, 0x100(a2)
  S_CHECK(50, t2, 0xa1)
  ld    t2, 0x100(a1)
  S_CHECK(51, t2, 0xa1)
  # Flush.
  li    t1, 0xa2
  sd    t1, 0x108(a1)
  cbo.flush (a0)
  ld    t2, 0x108(a2)
  S_CHECK(52, t2, 0xa2)
  ld    t2, 0x108(a1)
  S_CHECK(53, t2, 0xa2)
  # Clean and flush of a clean block.
  ld    t2, 0x100(a1)
  cbo.clean (a0)
  cbo.flush (a0)
  ld    t2, 0x100(a2)
  S_CHECK(54, t2, 0xa1)
  # Invalidate: a store through NC (to memory) becomes visible through PMA.
  addi  a0, a1, 0x140
  ld    t2, 0x140(a1)            # the block in the cache, clean
  li    t1, 0xa3
  sd    t1, 0x148(a2)
  cbo.inval (a0)
  ld    t2, 0x148(a1)
  S_CHECK(55, t2, 0xa3)
  # Zero, then clean: zeros in memory.
  addi  a0, a1, 0x1c0 + 0x2b
  cbo.zero (a0)
  cbo.clean (a0)
  ld    t2, 0x1c0(a2)
  S_CHECK(56, t2, 0)
  ld    t2, 0x1f8(a2)
  S_CHECK(57, t2, 0)
  ld    t2, 0x1b8(a2)
  S_CHECK(58, t2, 0x9999)
  ld    t2, 0x200(a2)
  S_CHECK(59, t2, 0x9999)
  # The IO mapping of the same page reads memory too.
  li    t3, VA_IO
  ld    t2, 0x100(t3)
  S_CHECK(60, t2, 0xa1)
  ecall

s_faults:
  li    s3, 0
  # Block-aligned operands (see the header: Spike reports the block's base in tval).
  li    a0, VA_INV + 0x40
  S_ALL_OPS(61, 15, 15)
  li    a0, VA_RO + 0x40
  S_ALL_OPS(65, 0, 15)
  li    a0, VA_NOA + 0x40
  S_ALL_OPS(69, 15, 15)
  li    a0, VA_NOD + 0x40
  S_ALL_OPS(73, 0, 15)
  li    a0, VA_U + 0x40
  S_ALL_OPS(77, 15, 15)
  li    t0, SSTATUS_SUM
  csrs  sstatus, t0
  S_NOTRAP(81, cbo.clean (a0))
  S_NOTRAP(82, cbo.zero (a0))
  li    t0, SSTATUS_SUM
  csrc  sstatus, t0
  li    a0, VA_RSV + 0x40
  S_FAULT(83, 15, cbo.clean (a0))
  S_FAULT(84, 15, cbo.zero (a0))
  S_FAULT(85, 13, ld t2, 0(a0))
  li    a0, VA_PMP + 0x40
  S_ALL_OPS(86, 7, 7)
  # Prefetch hints never trap, not even where a load would fault.
  li    a0, VA_INV
  S_NOTRAP(90, prefetch.r 0(a0))
  S_NOTRAP(91, prefetch.w 0(a0))
  ecall

s_inval_flush:
  li    s3, 0
  li    t1, 0xa4
  sd    t1, 0x240(a1)
  addi  a0, a1, 0x240
  cbo.inval (a0)
  ld    t2, 0x240(a2)
  S_CHECK(92, t2, 0xa4)
  ld    t2, 0x240(a1)
  S_CHECK(93, t2, 0xa4)
  ecall

s_nc_reserved:
  li    s3, 0
  li    a0, VA_NC + 0x100
  S_FAULT(94, 13, ld t2, 0(a0))
  ecall

s_tval:
  li    s3, 0
  li    a0, VA_INV + 0x29
  S_FAULT(95, 15, cbo.clean (a0))
  S_FAULT(96, 15, cbo.zero (a0))
  li    a0, VA_PMP + 0x3f
  S_FAULT(97, 7, cbo.flush (a0))
  li    a0, VA_RO + 0x11
  S_FAULT(98, 15, cbo.zero (a0))
  ecall

s_nc_ops:
  li    s3, 0
  li    t1, 0xa5
  sd    t1, 0x2c0(a1)
  addi  a0, a2, 0x2c0
  S_NOTRAP(99, cbo.clean (a0))
  S_NOTRAP(100, cbo.flush (a0))
  ld    t2, 0x2c0(a2)
  S_CHECK(101, t2, 0xa5)
  addi  a0, a2, 0x300 + 0x18
  S_NOTRAP(102, cbo.zero (a0))
  ld    t2, 0x300(a2)
  S_CHECK(103, t2, 0)
  ld    t2, 0x338(a2)
  S_CHECK(104, t2, 0)
  ecall

# The four operations on a0, their causes in s6 (zero), s7 (clean), s8 (flush), s11 (inval);
# s5 = the tval of the zero.
s_ops:
u_ops:
  li    s2, 0
  li    s4, 0
  cbo.zero (a0)
  mv    s6, s2
  mv    s5, s4
  li    s2, 0
  cbo.clean (a0)
  mv    s7, s2
  li    s2, 0
  cbo.flush (a0)
  mv    s8, s2
  li    s2, 0
  cbo.inval (a0)
  mv    s11, s2
  ecall

# ---------------------------------------------------------------------------------------
  .balign 64
mtrap:
  csrr  s2, mcause
  csrr  s4, mtval
  li    gp, 8
  beq   s2, gp, 1f
  li    gp, 9
  beq   s2, gp, 1f
  csrr  gp, mepc
  addi  gp, gp, 4
  csrw  mepc, gp
  mret
1:
  csrw  mepc, s9
  li    gp, 0x1800
  csrs  mstatus, gp
  mret

  .section .data
  .balign 4096
root:
  .zero 4096
l1:
  .zero 4096
l0:
  .zero 4096
pg_rw:
  .fill 0x1b8 / 8, 8, 0
  .fill (0x208 - 0x1b8) / 8, 8, 0x9999
  .fill (4096 - 0x208) / 8, 8, 0
pg_ro:
  .fill 512, 8, 0x1234
pg_pmp:
  .zero 4096
pg_u:
  .zero 4096
mbuf:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
  .dword 0x3333, 0, 0, 0, 0, 0, 0, 0
  .zero 4096 - 128
zbuf:
  .fill 64, 8, 0x7777
  .balign 4096
TOHOST_BLOCK
