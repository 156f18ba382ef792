/* Body of the load programs with malformed refill bursts and refills of good lines around
   them (axi_rlast_late_loads.S, axi_rlast_tail_loads.S): the program declares the page
   `bad_page` as a read protocol-fault range (WH_AXI_PROT_PAGE below) and includes this. Each
   of 8 rounds loads 8 lines of `good_page` not read before and, seventh of the eight, a line
   of `bad_page`, back to back: the refills are in flight together, and the refills and
   fetches after the malformed burst ends take its ID. Each good load must return its data
   (every doubleword of `good_page` holds its own address) and take no fault; the load of
   the malformed line must take a load access fault with mtval its address; the bus-error
   record must hold a read-side protocol error (when it reads nonzero). Cover: at least 8 bus
   errors (EV_BUS_ERROR) on the core. */
#ifndef WH_AXI_RLAST_LOADS_H
#define WH_AXI_RLAST_LOADS_H

/* Range `name` of the bench's protocol faults = the 4 KiB page at `page`. */
#define WH_AXI_PROT_PAGE(name, page)    \
  .globl wh_axi_prot_##name##_lo;      \
  .globl wh_axi_prot_##name##_hi;      \
  .set wh_axi_prot_##name##_lo, page;  \
  .set wh_axi_prot_##name##_hi, page + 0xfff

/* The load at `off` from a0 must have returned its own address. */
#define CHECK_OWN(num, reg, off) \
  addi  t0, a0, off;             \
  CHECK_REG(num, reg, t0)

/* Round `r`: 8 good lines from good_page + 0x200 * r and the bad line bad_page + 64 * r. */
#define LOAD_ROUND(r)                  \
  la    a0, good_page + 0x200 * (r);   \
  la    a1, bad_page + 64 * (r);       \
  li    s2, 0;                         \
  li    s3, 0;                         \
  ld    a2, 0x000(a0);                 \
  ld    a3, 0x048(a0);                 \
  ld    a4, 0x090(a0);                 \
  ld    a5, 0x0d8(a0);                 \
  ld    a6, 0x100(a0);                 \
  ld    a7, 0x148(a0);                 \
  ld    s6, 0x8(a1);                   \
  ld    s7, 0x1b0(a0);                 \
  ld    s8, 0x1f8(a0);                 \
  CHECK(10 * (r) + 1, s2, 5);          \
  addi  t0, a1, 8;                     \
  CHECK_REG(10 * (r) + 2, s3, t0);     \
  CHECK_OWN(10 * (r) + 3, a2, 0x000);  \
  CHECK_OWN(10 * (r) + 3, a3, 0x048);  \
  CHECK_OWN(10 * (r) + 4, a4, 0x090);  \
  CHECK_OWN(10 * (r) + 4, a5, 0x0d8);  \
  CHECK_OWN(10 * (r) + 5, a6, 0x100);  \
  CHECK_OWN(10 * (r) + 5, a7, 0x148);  \
  CHECK_OWN(10 * (r) + 6, s7, 0x1b0);  \
  CHECK_OWN(10 * (r) + 6, s8, 0x1f8);  \
  CHECK(10 * (r) + 7, s5, (r) + 1);    \
  CHECK_PROT_RECORD(10 * (r) + 8, 0)

  .option norvc
  REQUIRE_COVER_N(CovBusError, 8)
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    s5, 0
  .globl wh_spike_until_begin
wh_spike_until_begin:
  LOAD_ROUND(0)
  LOAD_ROUND(1)
  LOAD_ROUND(2)
  LOAD_ROUND(3)
  LOAD_ROUND(4)
  LOAD_ROUND(5)
  LOAD_ROUND(6)
  LOAD_ROUND(7)
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:

  # Handler: s2 = mcause, s3 = mtval, s5 counts the traps; skips the faulting instruction.
  .balign 4
mtrap:
  csrr  s2, mcause
  csrr  s3, mtval
  addi  s5, s5, 1
  SKIP_MRET

  .section .data
  .balign 4096
good_page:
  .set i, 0
  .rept 512
  .dword good_page + 8 * i
  .set i, i + 1
  .endr
bad_page:
  .rept 512
  .dword 0x5ad0000000000000
  .endr

TOHOST_BLOCK

#endif
