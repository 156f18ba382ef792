# Physical memory protection (RISC-V privileged specification, "Physical Memory Protection":
# NAPOT regions, priority of the lowest-numbered matching entry, R/W/X checked on S-mode
# loads, stores, AMOs and instruction fetches, the access-fault cause of the access type,
# page-table walks checked as S-mode loads and faulting with the original access's type, the
# lock bit: a locked entry is enforced in M-mode and its pmpcfg and pmpaddr ignore writes).
# Entries, with 4 KiB NAPOT pages (the 4 KiB grain):
#   0 ro_page R only, 1 nx_page R W (no X), 2 na_page no access, 3 all memory R W X.
# Each probe runs in S-mode and ends in a trap to M (the access's fault, or an ECALL after an
# access that must not fault); the handler records mcause and mtval and resumes in M.
#include "test_macros.h"
#include "sv39.h"

  .equ CAUSE_FETCH_ACCESS, 1
  .equ CAUSE_LOAD_ACCESS, 5
  .equ CAUSE_STORE_ACCESS, 7
  .equ CAUSE_ECALL_S, 9
  .equ PMP_R, 0x01
  .equ PMP_W, 0x02
  .equ PMP_X, 0x04
  .equ PMP_NAPOT, 0x18
  .equ PMP_L, 0x80
  .equ LOW_VA, 0x40000000        # root[1]: its walk reads na_page

/* pmpaddr<n> := the NAPOT encoding of the 4 KiB page at `page`. Uses t0. */
#define PMP_PAGE(n, page)  \
  la    t0, page;          \
  srli  t0, t0, 2;         \
  ori   t0, t0, 0x1ff;     \
  csrw  pmpaddr##n, t0

/* Run `target` in S-mode; its trap comes back to M at the next instruction with mcause in
   s2 and mtval in s3. Uses t0. */
#define PROBE(target)      \
  la    s11, 3003f;        \
  ENTER_S(target);         \
3003:

/* The probe's trap had cause `cause` and tval the address in `addr_reg`: fail code `num`
   or num + 1. */
#define EXPECT(num, cause, addr_reg) \
  CHECK(num, s2, cause);             \
  CHECK_REG(num + 1, s3, addr_reg)

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, mtrap
  csrw  mtvec, t0
  PMP_PAGE(0, ro_page)
  PMP_PAGE(1, nx_page)
  PMP_PAGE(2, na_page)
  li    t0, -1
  csrw  pmpaddr3, t0
  li    t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 24) | (PMP_NAPOT << 16) | \
            ((PMP_NAPOT | PMP_R | PMP_W) << 8) | (PMP_NAPOT | PMP_R)
  csrw  pmpcfg0, t0
  csrr  t1, pmpcfg0
  CHECK_REG(1, t1, t0)
  la    s4, ro_page
  la    s5, nx_page
  la    s6, na_page

  # A load from the read-only page succeeds (the ECALL after it traps).
  PROBE(s_load_ro)
  CHECK(2, s2, CAUSE_ECALL_S)
  CHECK(3, a1, 0x1234)
  # A store and an AMO to it fault as stores (entry 0 matches before entry 3).
  PROBE(s_store_ro)
  EXPECT(4, CAUSE_STORE_ACCESS, s4)
  PROBE(s_amo_ro)
  EXPECT(6, CAUSE_STORE_ACCESS, s4)
  # Readable, writable, not executable: a store succeeds, a fetch faults.
  PROBE(s_store_nx)
  CHECK(8, s2, CAUSE_ECALL_S)
  PROBE(s_jump_nx)
  EXPECT(9, CAUSE_FETCH_ACCESS, s5)
  # No access: a load faults.
  PROBE(s_load_na)
  EXPECT(11, CAUSE_LOAD_ACCESS, s6)
  # M-mode is not checked by an unlocked entry.
  ld    a1, 0(s6)
  CHECK(13, a1, 0x5678)
  ld    a1, 0(s5)
  CHECK(14, a1, 77)

  # Page walks are checked as S-mode loads: root[2] maps the program 1:1 as a 1 GiB page,
  # root[1] points into na_page, so a walk for LOW_VA faults with the access's own type.
  li    a1, 0x80000000
  SET_PTE(pt_root, 2, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  la    a1, na_page
  SET_PTE(pt_root, 1, a1, PTE_V)
  SET_SATP(pt_root, 0)
  sfence.vma
  li    s7, LOW_VA
  PROBE(s_load_low)
  EXPECT(15, CAUSE_LOAD_ACCESS, s7)
  PROBE(s_store_low)
  EXPECT(17, CAUSE_STORE_ACCESS, s7)
  csrw  satp, zero
  sfence.vma

  # Locked, entry 2 (no access) is enforced in M-mode, and writes to its registers are
  # ignored.
  li    t0, PMP_L << 16
  csrs  pmpcfg0, t0
  csrr  s8, pmpcfg0
  csrr  s9, pmpaddr2
  la    s11, 1f
  ld    a1, 0(s6)
  EXIT_CODE(19)
1:
  EXPECT(20, CAUSE_LOAD_ACCESS, s6)
  li    t0, 0xff << 16
  csrc  pmpcfg0, t0
  csrr  t1, pmpcfg0
  CHECK_REG(22, t1, s8)
  csrw  pmpaddr2, zero
  csrr  t1, pmpaddr2
  CHECK_REG(23, t1, s9)
  PASS

# M-mode trap handler: mcause to s2, mtval to s3, resume in M at s11.
  .balign 4
mtrap:
  csrr  s2, mcause
  csrr  s3, mtval
  li    t0, 0x1800
  csrs  mstatus, t0
  csrw  mepc, s11
  mret

# S-mode probes
s_load_ro:
  ld    a1, 0(s4)
  ecall
s_store_ro:
  li    t1, 1
  sd    t1, 0(s4)
  ecall
s_amo_ro:
  li    t1, 1
  amoadd.d t2, t1, (s4)
  ecall
s_store_nx:
  li    t1, 77
  sd    t1, 0(s5)
  ecall
s_jump_nx:
  jr    s5
s_load_na:
  ld    a1, 0(s6)
  ecall
s_load_low:
  ld    a1, 0(s7)
  ecall
s_store_low:
  sd    zero, 0(s7)
  ecall

  .section .data
  .balign 4096
ro_page:
  .dword 0x1234
  .balign 4096
nx_page:
  ecall                          # never fetched: entry 1 gives no X
  .balign 4096
na_page:
  .dword 0x5678
  .balign 4096
pt_root:
  .zero 4096

TOHOST_BLOCK
