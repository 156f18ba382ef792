# Polling an interrupt line: with every interrupt disabled (mie = 0), the program raises the
# supervisor external interrupt line through the bench's interrupt mailbox (wh_irq_mailbox)
# after a delay and polls mip until SEIP (bit 9) reads 1, then lowers the line and polls until
# SEIP reads 0; 24 rounds with delays 1..24 cycles, so the rise lands at every distance from
# a read; then 8 rounds polling sip with SEI delegated (mideleg bit 9). The core sees a line
# through its synchronizer, so a read close to the change returns the old level: the
# reference model must give each read the level the core's CSR file had at that read, and
# checks every read. The polls lie in wh_async_begin_poll..wh_async_end_poll: Spike never
# sees the mailbox's line, so on Spike each rising poll ends at its bound POLL_LIMIT; the
# polls leave every register the rest of the program reads as they found it.
#include "test_macros.h"

  .equ MIP_SEIP,   0x200
  .equ ROUNDS_MIP, 24
  .equ ROUNDS_SIP, 8
  .equ POLL_LIMIT, 400

  .option norvc
  .section .text.init
  .globl _start
_start:
  csrw  mie, zero
  csrw  mideleg, zero
  la    s0, wh_irq_mailbox
  li    s1, ROUNDS_MIP
  li    s2, 1
round_mip:
  slli  t0, s2, 16
  ori   t0, t0, MIP_SEIP
  sd    t0, 0(s0)
  jal   ra, poll_mip_set
  sd    zero, 0(s0)
  jal   ra, poll_mip_clear
  addi  s2, s2, 1
  addi  s1, s1, -1
  bnez  s1, round_mip
  # sip shows SEIP once SEI is delegated.
  li    t0, MIP_SEIP
  csrw  mideleg, t0
  li    s1, ROUNDS_SIP
round_sip:
  slli  t0, s2, 16
  ori   t0, t0, MIP_SEIP
  sd    t0, 0(s0)
  jal   ra, poll_sip_set
  sd    zero, 0(s0)
  jal   ra, poll_sip_clear
  addi  s2, s2, 3
  addi  s1, s1, -1
  bnez  s1, round_sip
  csrw  mideleg, zero
  # Nothing the polls did is visible: s2 counted every round.
  CHECK(1, s2, 1 + ROUNDS_MIP + 3 * ROUNDS_SIP)
  PASS

  # Poll routines: t0 and t2 are scratch and are 0 on return.
  .balign 64
  .globl wh_async_begin_poll
wh_async_begin_poll:
poll_mip_set:
  li    t2, POLL_LIMIT
1:
  csrr  t0, mip
  andi  t0, t0, MIP_SEIP
  bnez  t0, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
2:
  li    t0, 0
  li    t2, 0
  ret
poll_mip_clear:
  li    t2, POLL_LIMIT
1:
  csrr  t0, mip
  andi  t0, t0, MIP_SEIP
  beqz  t0, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
2:
  li    t0, 0
  li    t2, 0
  ret
poll_sip_set:
  li    t2, POLL_LIMIT
1:
  csrr  t0, sip
  andi  t0, t0, MIP_SEIP
  bnez  t0, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
2:
  li    t0, 0
  li    t2, 0
  ret
poll_sip_clear:
  li    t2, POLL_LIMIT
1:
  csrr  t0, sip
  andi  t0, t0, MIP_SEIP
  beqz  t0, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
2:
  li    t0, 0
  li    t2, 0
  ret
  .globl wh_async_end_poll
wh_async_end_poll:

  .section .data
  .balign 64
  .globl wh_irq_mailbox
wh_irq_mailbox:
  .dword 0

  TOHOST_BLOCK
