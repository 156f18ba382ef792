/* Body of the fetch programs with malformed refill bursts (axi_rlast_ifetch*.S): the program
   declares the ranges of lines bad0..bad2 (WH_AXI_PROT_LINE) and includes this. bad0 is
   reached first by a JALR to its start, every client otherwise idle, bad1 and bad2 by JALRs
   into their middle, then each by falling through from the line before it (not cached yet:
   its demand refill starts the next-line prefetch of the malformed line, and the fetch of the
   line then refills it on demand). Each must take an instruction access fault with mtval the
   fetch address, the bus-error record a read-side protocol error (when it reads nonzero), and
   the program goes on. Cover: at least 6 bus errors (EV_BUS_ERROR) on the core. */
#ifndef WH_AXI_RLAST_FETCH_H
#define WH_AXI_RLAST_FETCH_H

  .option norvc
  REQUIRE_COVER_N(CovBusError, 6)
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    s4, 0
  .globl wh_spike_until_begin
wh_spike_until_begin:
  # JALRs: the demand refill's burst is malformed.
  FETCH_PROT_FAULTS(1, bad0, bad0)
  FETCH_PROT_FAULTS(2, bad1 + 0x30, bad1 + 0x30)
  FETCH_PROT_FAULTS(3, bad2 + 0x24, bad2 + 0x24)
  # Falling through: the next-line prefetch's burst is malformed, then the demand refill's.
  FETCH_PROT_FAULTS(4, lead0 + 0x30, bad0)
  FETCH_PROT_FAULTS(5, lead1 + 0x30, bad1)
  FETCH_PROT_FAULTS(6, lead2 + 0x30, bad2)
  # Memory still answers, and the core still fetches a good line.
  la    a5, value
  ld    a1, 0(a5)
  CHECK(7, a1, 0x0123456789abcdef)
  la    a5, good_line
  jalr  ra, a5
  CHECK(8, a0, 0x5a)
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:

bad_exec:
  EXIT_CODE(99)

  # Handler: s2 = mcause, s3 = mtval; returns to ra for a fetch fault (s4 set), else skips.
  .balign 4
mtrap:
  MTRAP_RECORD_FAULT

  # The lines of the tests, in a page of their own.
  .balign 4096
  PROT_FETCH_LINES(0, bad_exec)
  PROT_FETCH_LINES(1, bad_exec)
  PROT_FETCH_LINES(2, bad_exec)
good_line:
  li    a0, 0x5a
  ret

  .section .data
  .balign 16
value:
  .dword 0x0123456789abcdef, 0

TOHOST_BLOCK

#endif
