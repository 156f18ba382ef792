# Hardware D update only for stores that commit (RISC-V privileged specification, "Virtual
# Address Translation Process" and the Svadu extension: the A bit may be set by a speculative
# access, the D update must be exact, and the hart's own later accesses observe it in program
# order). An S-mode kernel maps eight 4 KiB pages with A set and D clear and loads from each,
# so its translation is cached. Per page, a branch whose condition comes late (a multiply and
# a divide) jumps over a store and an AMO to the page; the branch is new to the predictor, so
# fetch falls through and the store and the AMO execute on the wrong path. Afterwards every
# PTE still has D clear and the words are unchanged. Then a store that commits, and an AMO that
# commits, each followed at once by a load of the PTE, find D set.
#include "test_macros.h"
#include "sv39.h"

  .equ VA_BASE, 0x40000000
  .equ PAGES, 8

  .option norvc
  .section .text.init
  .globl _start
_start:
  PMP_ALLOW_ALL
  ENABLE_ADUE
  la    t0, mtrap
  csrw  mtvec, t0
  ENTER_S(kmain)

# A branch over a store and an AMO to page n; s8 = 1, so the branch is taken.
.macro WRONG_PATH n
  li    a0, VA_BASE + (\n) * 4096
  mul   t4, s8, s8
  div   t4, t4, s8
  bnez  t4, 1f
  sd    s9, 0(a0)
  amoadd.d zero, s9, (a0)
1:
.endm

kmain:
  SV39_KERNEL_AND_LOW(pt_root, pt_l1, pt_l0)
  # Leaf PTEs with A set and D clear.
  la    a2, pt_l0
  la    a1, pages
  li    s5, 4096
  li    t3, PAGES
1:
  MAKE_PTE(t0, a1, PTE_V | PTE_R | PTE_W | PTE_A)
  sd    t0, 0(a2)
  addi  a2, a2, 8
  add   a1, a1, s5
  addi  t3, t3, -1
  bnez  t3, 1b
  SET_SATP(pt_root, 0)
  sfence.vma
  # A load from each page caches its translation (A is set: no update).
  li    a0, VA_BASE
  li    t3, PAGES
2:
  ld    t5, 0(a0)
  add   s3, s3, t5
  add   a0, a0, s5
  addi  t3, t3, -1
  bnez  t3, 2b
  li    s8, 1
  li    s9, 0x55
  WRONG_PATH 0
  WRONG_PATH 1
  WRONG_PATH 2
  WRONG_PATH 3
  WRONG_PATH 4
  WRONG_PATH 5
  WRONG_PATH 6
  WRONG_PATH 7
  # Every PTE still has A set and D clear, and every page's first word is still zero.
  la    a2, pt_l0
  li    a0, VA_BASE
  li    t3, PAGES
3:
  ld    t0, 0(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(1, t0, PTE_A)
  ld    t0, 0(a0)
  CHECK(2, t0, 0)
  addi  a2, a2, 8
  add   a0, a0, s5
  addi  t3, t3, -1
  bnez  t3, 3b
  CHECK(3, s3, 0)
  # A store that commits sets D, and the load of the PTE right after it sees D.
  li    a0, VA_BASE
  la    a2, pt_l0
  sd    s9, 8(a0)
  ld    t0, 0(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(4, t0, PTE_A | PTE_D)
  # Likewise an AMO (performed at the ROB head) on page 1.
  li    a0, VA_BASE + 4096
  amoadd.d t1, s9, (a0)
  ld    t0, 8(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(5, t0, PTE_A | PTE_D)
  CHECK(6, t1, 0)
  ld    t0, 0(a0)
  CHECK(7, t0, 0x55)
  # The other pages are unchanged.
  ld    t0, 16(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(8, t0, PTE_A)
  PASS

  .balign 4
mtrap:
  csrr  t6, mcause
  addi  t6, t6, 0x100
  slli  t6, t6, 1
  ori   t6, t6, 1
  la    t5, tohost
  sd    t6, 0(t5)
4:
  j     4b

  SV39_TABLES(pt_root, pt_l1, pt_l0)
  .balign 4096
pages:
  .zero 4096 * PAGES

TOHOST_BLOCK
