/* Interrupts that land on every position of a loop, from the bench's interrupt mailbox
   (wh_irq_mailbox): the handler lowers the machine external interrupt line and raises it
   again after a delay that sweeps 1..61 cycles (next delay = 1 + (previous * 5 + 3) mod 61).

   IRQ_SWEEP_HANDLER: the handler, between wh_async_begin and wh_async_end (the reference
   model checks it on the core; Spike, which never takes the interrupts, skips it). t0 swaps
   with mscratch, which must hold irq_sweep_save; t1 and t2 are saved there, so the handler
   leaves every register and every location of the program unchanged. IRQ_SWEEP_DATA: the
   mailbox and the save area, in the data section. IRQ_SWEEP_START(delay): mtvec, mscratch and
   mie set, the first interrupt raised `delay` cycles later (mstatus.MIE is the program's).
   Uses t0 and t1. */
#ifndef WH_IRQ_SWEEP_H
#define WH_IRQ_SWEEP_H

#define IRQ_SWEEP_MEI 0x800

#define IRQ_SWEEP_START(delay)                 \
  la    t0, wh_async_begin;                    \
  csrw  mtvec, t0;                             \
  la    t0, irq_sweep_save;                    \
  csrw  mscratch, t0;                          \
  li    t0, IRQ_SWEEP_MEI;                     \
  csrw  mie, t0;                               \
  la    t1, wh_irq_mailbox;                    \
  li    t0, ((delay) << 16) | IRQ_SWEEP_MEI;   \
  sd    t0, 0(t1)

#define IRQ_SWEEP_HANDLER                      \
  .balign 64;                                  \
  .globl wh_async_begin;                       \
wh_async_begin:                                \
  csrrw t0, mscratch, t0;                      \
  sd    t1, 0(t0);                             \
  sd    t2, 8(t0);                             \
  la    t1, wh_irq_mailbox;                    \
  sd    zero, 0(t1);                           \
  ld    t2, 16(t0);                            \
  slli  t1, t2, 2;                             \
  add   t2, t2, t1;                            \
  addi  t2, t2, 3;                             \
  li    t1, 61;                                \
  remu  t2, t2, t1;                            \
  addi  t2, t2, 1;                             \
  sd    t2, 16(t0);                            \
  slli  t2, t2, 16;                            \
  li    t1, IRQ_SWEEP_MEI;                     \
  or    t2, t2, t1;                            \
  la    t1, wh_irq_mailbox;                    \
  sd    t2, 0(t1);                             \
  ld    t1, 0(t0);                             \
  ld    t2, 8(t0);                             \
  csrrw t0, mscratch, t0;                      \
  mret;                                        \
  .globl wh_async_end;                         \
wh_async_end:

#define IRQ_SWEEP_DATA                         \
  .balign 64;                                  \
  .globl wh_irq_mailbox;                       \
wh_irq_mailbox:                                \
  .dword 0;                                    \
  .balign 64;                                  \
irq_sweep_save:                                \
  .dword 0, 0, 1, 0

#endif
