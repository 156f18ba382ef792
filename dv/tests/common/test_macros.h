/* Macros of the directed assembly programs. A program starts at _start in machine mode,
   checks its results with CHECK (the failing check's number is the fail code) and ends with
   PASS. wh_perf holds the figures a measuring program reports to the bench. */
#ifndef WH_TEST_MACROS_H
#define WH_TEST_MACROS_H

#include "wh_topdown.h"

#define TOHOST_BLOCK                 \
  .section .tohost, "aw", @progbits; \
  .balign 64;                        \
  .globl tohost;                     \
tohost:                              \
  .dword 0;                          \
  .balign 64;                        \
  .globl fromhost;                   \
fromhost:                            \
  .dword 0;                          \
  .text

/* End the run with fail code `code` (0 passes). Uses t5 and t6. */
#define EXIT_CODE(code)  \
  li    t6, ((code) << 1) | 1; \
  la    t5, tohost;    \
  sd    t6, 0(t5);     \
1000:                  \
  j     1000b

#define PASS EXIT_CODE(0)

/* Compare register `reg` with constant `val`; on a mismatch end with fail code `num`. */
#define CHECK(num, reg, val) \
  li    t6, val;             \
  beq   reg, t6, 2000f;      \
  li    t6, ((num) << 1) | 1; \
  la    t5, tohost;          \
  sd    t6, 0(t5);           \
1001:                        \
  j     1001b;               \
2000:

/* Compare register `reg` with register `exp` (not t5 or t6); fail code `num` on a mismatch. */
#define CHECK_REG(num, reg, exp) \
  beq   reg, exp, 2001f;     \
  li    t6, ((num) << 1) | 1; \
  la    t5, tohost;          \
  sd    t6, 0(t5);           \
1002:                        \
  j     1002b;               \
2001:

/* PMP entry 0 = NAPOT over the whole physical address space with R, W and X (what firmware
   does before it runs S or U code: with PMP implemented and no entry matching, S and U
   accesses fail). Programs that leave M-mode start with it. Uses t0. */
#ifndef WH_NO_PMP
#define PMP_ALLOW_ALL         \
  li    t0, -1;               \
  csrw  pmpaddr0, t0;         \
  li    t0, 0x1f;             \
  csrw  pmpcfg0, t0
#else
/* Built for diagnosing a core without PMP (run with +pmp_regions=0), never by make. */
#define PMP_ALLOW_ALL
#endif

/* Leave M-mode for S-mode (ENTER_S) or U-mode (ENTER_U) at `label` through mret. Uses t0. */
#define ENTER_S(label)        \
  li    t0, 0x1800;           \
  csrc  mstatus, t0;          \
  li    t0, 0x0800;           \
  csrs  mstatus, t0;          \
  la    t0, label;            \
  csrw  mepc, t0;             \
  mret

#define ENTER_U(label)        \
  li    t0, 0x1800;           \
  csrc  mstatus, t0;          \
  la    t0, label;            \
  csrw  mepc, t0;             \
  mret

/* Return from a trap past the 4-byte instruction that raised it (programs built without
   RVC). Uses t0. */
#define SKIP_MRET            \
  csrr  t0, mepc;            \
  addi  t0, t0, 4;           \
  csrw  mepc, t0;            \
  mret

#define SKIP_SRET            \
  csrr  t0, sepc;            \
  addi  t0, t0, 4;           \
  csrw  sepc, t0;            \
  sret

/* Machine trap handler of the access-fault programs: s2 = mcause, s3 = mtval; returns to ra
   for a fetch fault (the program sets s4 before it jumps to the faulting address), else past
   the faulting 4-byte instruction. Uses t0. */
#define MTRAP_RECORD_FAULT   \
  csrr  s2, mcause;          \
  csrr  s3, mtval;           \
  bnez  s4, 1f;              \
  SKIP_MRET;                 \
1:                           \
  csrw  mepc, ra;            \
  mret

/* The program exists to hit cover point `point` of the core's corner-case cover module: the
   bench fails the run when its count stays at 0 (or no cover module is bound). */
#define REQUIRE_COVER(point)      \
  .globl wh_cover_required;       \
  .set wh_cover_required, 1;      \
  .globl wh_cover_##point;        \
  .set wh_cover_##point, 1

/* Figures a measuring program hands to the bench (printed by make perf); wh_perf[10..15]
   hold a top-down window's figures when the program opens one (TOPDOWN_BEGIN, TOPDOWN_END of
   wh_topdown.h; zero otherwise). */
#define WH_PERF_BLOCK          \
  .section .data;              \
  .balign 8;                   \
  .globl wh_perf;              \
wh_perf:                       \
  .dword 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0; \
  .text

/* Start of a measured region: mhpmcounter3/4 count pairs formed and refused; the start
   values are kept in s8..s11, which the measured code must not use. */
#define PERF_BEGIN             \
  li    t0, 9;                 \
  csrw  mhpmevent3, t0;        \
  li    t0, 10;                \
  csrw  mhpmevent4, t0;        \
  csrr  s8, mhpmcounter3;      \
  csrr  s9, mhpmcounter4;      \
  csrr  s10, minstret;         \
  csrr  s11, mcycle

/* End of the region: the deltas and `units` go to wh_perf[0..4]. Uses t0..t4. */
#define PERF_END(units)        \
  csrr  t0, mcycle;            \
  csrr  t1, minstret;          \
  csrr  t2, mhpmcounter3;      \
  csrr  t3, mhpmcounter4;      \
  la    t4, wh_perf;           \
  sub   t0, t0, s11;           \
  sd    t0, 0(t4);             \
  sub   t1, t1, s10;           \
  sd    t1, 8(t4);             \
  sub   t2, t2, s8;            \
  sd    t2, 16(t4);            \
  sub   t3, t3, s9;            \
  sd    t3, 24(t4);            \
  li    t0, units;             \
  sd    t0, 32(t4)

/* The bus-error record mbuserr (registers document), when it holds an error, must be a
   protocol error (VALID, KIND 2) of AXI ID direction `dir` (0 read, 8 write: bit 3 of ADDR,
   the ID below it); it is then cleared. A record that reads 0 is not checked: the reference
   model running alone reads 0. Fail codes `num` and `num` + 1. Uses t0 and t1. */
#define CHECK_PROT_RECORD(num, dir) \
  csrr  t0, 0x7c1;             \
  beqz  t0, 2002f;             \
  andi  t1, t0, 8;             \
  CHECK(num, t1, dir);         \
  andi  t1, t0, 0xf;           \
  xor   t1, t0, t1;            \
  CHECK(num + 1, t1, 0xa000000000000000); \
  csrw  0x7c1, zero;           \
2002:

/* Range `name` of the bench's protocol faults (wh_axi_prot_<name>_lo/_hi; the bench's error
   injection) = the 64-byte line at `line`. */
#define WH_AXI_PROT_LINE(name, line)    \
  .globl wh_axi_prot_##name##_lo;      \
  .globl wh_axi_prot_##name##_hi;      \
  .set wh_axi_prot_##name##_lo, line;  \
  .set wh_axi_prot_##name##_hi, line + 63

/* A jump to `target` must take an instruction access fault with mtval = `addr` (handler
   MTRAP_RECORD_FAULT), and the bus-error record a read-side protocol error. Fail codes
   `num`, `num` + 20, `num` + 40 and `num` + 41. */
#define FETCH_PROT_FAULTS(num, target, addr) \
  li    s4, 1;                          \
  li    s2, 0;                          \
  la    a5, target;                     \
  auipc ra, 0;                          \
  addi  ra, ra, 12;                     \
  jr    a5;                             \
  li    s4, 0;                          \
  CHECK(num, s2, 1);                    \
  la    t0, addr;                       \
  CHECK_REG(num + 20, s3, t0);          \
  CHECK_PROT_RECORD(num + 40, 0)

/* Three 64-byte lines of code for a fetch-fault test, labels lead<k> and bad<k>: a line that
   falls through into bad<k> (a malformed line: never executed, its refill fails), then a line
   that is never executed (the next-line prefetch of bad<k>'s demand refill reads it, so no
   lead-in line is cached before its test). A line executed by mistake jumps to `fail`. */
#define PROT_FETCH_LINES(k, fail) \
  .balign 64;                     \
lead##k:                          \
  .rept 16;                       \
  nop;                            \
  .endr;                          \
bad##k:                           \
  .rept 32;                       \
  j     fail;                     \
  .endr

#endif
