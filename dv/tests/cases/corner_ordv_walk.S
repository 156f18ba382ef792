# Corner case: an ordering-violation flush while a page walk is updating A/D bits. An S-mode
# kernel maps eight 4 KiB pages with A and D clear. Per page, a store whose address comes
# late (through a multiply and a divide) is followed by a load of the same address whose
# base is ready at once: the load executes first and its walk sets A. The store finds D
# clear; as the privileged specification requires the D update to be exact, it waits until
# it is the oldest instruction, its walk then sets D, and its address finds the violation.
# A second pair follows on a kernel page with D set: its store's address comes a multiply
# after the divide, so its violation is found while the first store's walk updates D. Each
# round clears the PTEs' A and D bits and runs sfence.vma; the PTEs are checked after it.
#include "test_macros.h"
#include "sv39.h"

  .equ VA_BASE, 0x40000000
  .equ PAGES, 8
  .equ ROUNDS, 4

  .option norvc
  REQUIRE_COVER(CovOrderViolationWalk)
  .section .text.init
  .globl _start
_start:
  PMP_ALLOW_ALL
  ENABLE_ADUE
  la    t0, mtrap
  csrw  mtvec, t0
  ENTER_S(kmain)

kmain:
  la    a1, pt_l1k
  SET_PTE(pt_root, 2, a1, PTE_V)
  la    a1, pt_l1u
  SET_PTE(pt_root, 1, a1, PTE_V)
  li    a1, 0x80000000
  SET_PTE(pt_l1k, 0, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  la    a1, pt_l0
  SET_PTE(pt_l1u, 0, a1, PTE_V)
  SET_SATP(pt_root, 0)
  li    s5, 4096
  li    s8, 1
  la    s10, scratch
  li    s9, ROUNDS
round:
  # Leaf PTEs of the eight pages with A and D clear, then drop every cached translation.
  la    a2, pt_l0
  la    a1, pages
  li    t3, PAGES
1:
  MAKE_PTE(t0, a1, PTE_V | PTE_R | PTE_W)
  sd    t0, 0(a2)
  addi  a2, a2, 8
  add   a1, a1, s5
  addi  t3, t3, -1
  bnez  t3, 1b
  sfence.vma
  li    a0, VA_BASE
  li    t3, PAGES
  .balign 16
page_loop:
  mul   t4, a0, s8
  div   t4, t4, s8
  sd    s9, 0(t4)
  ld    t5, 0(a0)
  mul   t2, t4, zero
  add   t2, t2, s10
  sd    s9, 0(t2)
  ld    t1, 0(s10)
  add   s3, s3, t5
  add   s4, s4, t1
  add   a0, a0, s5
  addi  t3, t3, -1
  bnez  t3, page_loop
  # Every page's PTE now has A and D set.
  la    a2, pt_l0
  li    t3, PAGES
2:
  ld    t0, 0(a2)
  andi  t0, t0, PTE_A | PTE_D
  CHECK(1, t0, PTE_A | PTE_D)
  addi  a2, a2, 8
  addi  t3, t3, -1
  bnez  t3, 2b
  addi  s9, s9, -1
  bnez  s9, round
  # Each load returned the value its store wrote: 8 * (4 + 3 + 2 + 1).
  CHECK(2, s3, 80)
  CHECK(3, s4, 80)
  PASS

  .balign 4
mtrap:
  csrr  t6, mcause
  addi  t6, t6, 0x100
  slli  t6, t6, 1
  ori   t6, t6, 1
  la    t5, tohost
  sd    t6, 0(t5)
3:
  j     3b

  .section .data
  .balign 4096
pt_root: .zero 4096
pt_l1k:  .zero 4096
pt_l1u:  .zero 4096
pt_l0:   .zero 4096
pages:   .zero 4096 * PAGES
scratch: .zero 8

TOHOST_BLOCK
