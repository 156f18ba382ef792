/* Whistler-CPU performance counter driver (machine mode): program one of the eight
 * programmable counters with an event, start, stop and read it; read mcycle and minstret;
 * start and stop several counters in the same cycle; measure the top-down breakdown of
 * dispatch slots over a window ("Registers", section "Top-down accounting"). */
#ifndef WH_PERF_H
#define WH_PERF_H

#include <stdint.h>
#include "include/wh_csr.h"

/* counter: 3..10 (mhpmcounter3..10); event: WH_EV_*. Returns 0, or -1 for a bad counter. */
int wh_perf_program(unsigned counter, unsigned event);
/* Clear the counter and let it count (clears its mcountinhibit bit). */
int wh_perf_start(unsigned counter);
/* Stop the counter (sets its mcountinhibit bit); the value is kept. */
int wh_perf_stop(unsigned counter);
/* Current value; 0 for a bad counter. */
uint64_t wh_perf_read(unsigned counter);
/* Set the counter's value; -1 for a bad counter. */
int wh_perf_write(unsigned counter, uint64_t value);

static inline uint64_t wh_perf_cycles(void) { return wh_csr_read(WH_CSR_MCYCLE); }
static inline uint64_t wh_perf_instret(void) { return wh_csr_read(WH_CSR_MINSTRET); }

/* Replace mcountinhibit with `mask` in one instruction and return its previous value: every
 * counter named in the old and new masks stops or starts in the same cycle (the write takes
 * effect when the instruction commits). Masks are WH_COUNTER_* bits. */
static inline unsigned long wh_perf_inhibit_swap(unsigned long mask)
{
  unsigned long old;
  __asm__ volatile ("csrrw %0, " WH_STR(WH_CSR_MCOUNTINHIBIT) ", %1"
                    : "=r"(old) : "r"(mask) : "memory");
  return old;
}

/* Switch macro-op grouping on or off (CSR_MWHCTL bit 0), for A/B measurements. */
static inline void wh_perf_grouping(int on)
{
  if (on) {
    wh_csr_clear(WH_CSR_MWHCTL, WH_MWHCTL_GROUPING_OFF);
  } else {
    wh_csr_set(WH_CSR_MWHCTL, WH_MWHCTL_GROUPING_OFF);
  }
}

/* Top-down breakdown of the dispatch slots of one window, in slots. retiring + bad_spec +
 * frontend + memory + core = slots = width x cycles. */
struct wh_topdown {
  unsigned first;          /* first of the four counters used (set by wh_topdown_begin) */
  unsigned long inhibit;   /* mcountinhibit before the window */
  uint64_t start_cycles;
  uint64_t start_instret;
  uint64_t cycles;         /* mcycle over the window */
  uint64_t slots;          /* sum of the categories */
  uint64_t width;          /* slots / cycles: DecodeWidth when the categories add up */
  uint64_t retiring;       /* instructions retired (minstret) */
  uint64_t bad_spec;       /* dispatched + recovery slots - retired */
  uint64_t frontend;       /* front-end bound slots */
  uint64_t backend;        /* memory + core */
  uint64_t memory;         /* memory bound slots */
  uint64_t core;           /* core bound slots */
};

/* Open a window: stops every counter, programs mhpmcounter first..first+3 (first = 3..7) with
 * EV_TD_DISP_RECOVERY, EV_TD_FRONTEND, EV_TD_MEMORY and EV_TD_CORE from zero, notes mcycle and
 * minstret, then starts those four, mcycle, minstret and every counter that ran before in one
 * cycle. Returns 0, or -1 for a bad counter number. */
int wh_topdown_begin(struct wh_topdown *td, unsigned first);
/* Close the window: stops every counter in one cycle, reads them, computes the breakdown and
 * restores mcountinhibit. Returns 1 when the categories add up to a whole number of slots a
 * cycle between 1 and 8 and bad speculation is not negative, else 0. Computed without branches
 * on the counter values. */
int wh_topdown_end(struct wh_topdown *td);
/* A category's share of the window's slots, in units of 0.1 % (all ones when the window has
 * no slots). */
uint64_t wh_topdown_permille(const struct wh_topdown *td, uint64_t category_slots);

#endif /* WH_PERF_H */
