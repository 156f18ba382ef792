/* Sv39 helpers of the paging programs (RISC-V privileged specification, Sv39 section).

   SPIKE_PREAMBLE opens a program whose page tables leave A or D clear: Spike updates A and D
   in hardware (as the design does) only with the Svadu extension enabled through
   menvcfg.ADUE, a CSR the design does not have. The two instructions before wh_entry run on
   Spike only: the bench's boot stub jumps to wh_entry and the log comparison starts there. */
#ifndef WH_SV39_H
#define WH_SV39_H

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80

#define SATP_SV39 (8 << 60)

#define SPIKE_PREAMBLE       \
  li    t0, 1;               \
  slli  t0, t0, 61;          \
  csrs  0x30a, t0;           \
  .globl wh_entry;           \
wh_entry:

/* out = leaf or pointer PTE for the page-aligned physical address in pa. Uses out only. */
#define MAKE_PTE(out, pa, flags) \
  srli  out, pa, 2;             \
  ori   out, out, (flags)

/* table[index] = PTE(pa, flags). Uses t0 and t1. */
#define SET_PTE(table, index, pa, flags) \
  MAKE_PTE(t0, pa, flags);               \
  la    t1, table;                       \
  sd    t0, ((index) * 8)(t1)

/* satp = Sv39, ASID asid, root table `root`. Uses t0 and t1. */
#define SET_SATP(root, asid)  \
  la    t0, root;             \
  srli  t0, t0, 12;           \
  li    t1, 8;                \
  slli  t1, t1, 60;           \
  or    t0, t0, t1;           \
  li    t1, (asid);           \
  slli  t1, t1, 44;           \
  or    t0, t0, t1;           \
  csrw  satp, t0

#endif
