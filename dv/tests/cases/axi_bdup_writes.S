# A second B response for a device store's write ID while device stores and write-backs run
# back to back (integration guide, "Bus errors"; the bus interface unit's page, "Errors": a B
# response that arrives before its ID's next AW has been accepted is dropped with a
# protocol-error record). The program declares to the bench a range of PLIC priority
# registers whose writes are answered with B twice. Each of 8 rounds writes 16 lines that
# share a set in both configurations (more than the ways: the dirty lines are written back
# while the next stores miss), with a device store and a read of the lines just evicted
# after every second line, then reads each of them and each register back: each must hold what was written, no access may fault, and the
# bus-error record must hold a write-side protocol error (when it reads nonzero). The bench
# fails a run in which an AW's ID still has a B response to come, or a line is read before
# the B response of its write-back. The reference model does not see the duplicates.
#include "test_macros.h"

  .equ DEV, 0x0c000040
  .equ WB_BASE, 0x80400000
  .equ LINES, 16

  .globl wh_axi_prot_b_dup_lo
  .globl wh_axi_prot_b_dup_hi
  .set wh_axi_prot_b_dup_lo, DEV
  .set wh_axi_prot_b_dup_hi, DEV + 0x3f

/* The value of line `i` of round `r` (in t0). */
#define LINE_VALUE(r, i) li t0, 0x5a000000 + 0x100 * (r) + (i)

/* Line `j` of round `r` read back at once: the line the store to line j + 2 (bringup-min, 2
   ways) or j + 8 (vision-host, 8 ways) has just evicted, whose write-back must be answered
   before the line is read again. */
#define REREAD_LINE(r, j)                           \
  .if (j) >= 0;                                     \
  li    t1, WB_BASE + 64 * (r) + 0x1000 * (j);      \
  ld    a2, 0(t1);                                  \
  LINE_VALUE(r, j);                                 \
  CHECK_REG(600 + 16 * (r) + (j), a2, t0);          \
  .endif

/* Line `i` of round `r`: its store, and after every second line a device store and the
   lines just evicted read back. */
#define STORE_LINE(r, i)                            \
  LINE_VALUE(r, i);                                 \
  li    t1, WB_BASE + 64 * (r) + 0x1000 * (i);      \
  sd    t0, 0(t1);                                  \
  .if ((i) % 2) == 1;                               \
  sw    t0, (4 * ((i) / 2))(a1);                    \
  REREAD_LINE(r, (i) - 2);                          \
  REREAD_LINE(r, (i) - 8);                          \
  .endif

/* Line `i` of round `r` and its device register read back. */
#define CHECK_LINE(r, i)                            \
  li    t1, WB_BASE + 64 * (r) + 0x1000 * (i);      \
  ld    a2, 0(t1);                                  \
  LINE_VALUE(r, i);                                 \
  CHECK_REG(100 + 16 * (r) + (i), a2, t0);          \
  .if ((i) % 2) == 1;                               \
  lwu   a2, (4 * ((i) / 2))(a1);                    \
  CHECK_REG(300 + 16 * (r) + (i), a2, t0);          \
  .endif

#define ROUND(r)                                    \
  STORE_LINE(r, 0);  STORE_LINE(r, 1);  STORE_LINE(r, 2);  STORE_LINE(r, 3);  \
  STORE_LINE(r, 4);  STORE_LINE(r, 5);  STORE_LINE(r, 6);  STORE_LINE(r, 7);  \
  STORE_LINE(r, 8);  STORE_LINE(r, 9);  STORE_LINE(r, 10); STORE_LINE(r, 11); \
  STORE_LINE(r, 12); STORE_LINE(r, 13); STORE_LINE(r, 14); STORE_LINE(r, 15); \
  CHECK_LINE(r, 0);  CHECK_LINE(r, 1);  CHECK_LINE(r, 2);  CHECK_LINE(r, 3);  \
  CHECK_LINE(r, 4);  CHECK_LINE(r, 5);  CHECK_LINE(r, 6);  CHECK_LINE(r, 7);  \
  CHECK_LINE(r, 8);  CHECK_LINE(r, 9);  CHECK_LINE(r, 10); CHECK_LINE(r, 11); \
  CHECK_LINE(r, 12); CHECK_LINE(r, 13); CHECK_LINE(r, 14); CHECK_LINE(r, 15); \
  CHECK_PROT_RECORD(500 + 2 * (r), 8)

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  li    a1, DEV
  .globl wh_spike_until_begin
wh_spike_until_begin:
  ROUND(0)
  ROUND(1)
  ROUND(2)
  ROUND(3)
  ROUND(4)
  ROUND(5)
  ROUND(6)
  ROUND(7)
  PASS
  .globl wh_spike_until_end
wh_spike_until_end:

  # No access may trap: fail code 0x400 + mcause.
  .balign 4
mtrap:
  csrr  t0, mcause
  li    t6, ((0x400) << 1) | 1
  slli  t0, t0, 1
  add   t6, t6, t0
  la    t5, tohost
  sd    t6, 0(t5)
1:
  j     1b

TOHOST_BLOCK
