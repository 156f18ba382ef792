/* Whistler-CPU performance counter driver (machine mode): program one of the eight
 * programmable counters with an event, start, stop and read it; read mcycle and minstret. */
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

static inline uint64_t wh_perf_cycles(void) { return wh_csr_read(WH_CSR_MCYCLE); }
static inline uint64_t wh_perf_instret(void) { return wh_csr_read(WH_CSR_MINSTRET); }

/* Switch macro-op grouping on or off (CSR_MWHCTL bit 0), for A/B measurements. */
static inline void wh_perf_grouping(int on)
{
  if (on) {
    wh_csr_clear(WH_CSR_MWHCTL, WH_MWHCTL_GROUPING_OFF);
  } else {
    wh_csr_set(WH_CSR_MWHCTL, WH_MWHCTL_GROUPING_OFF);
  }
}

#endif /* WH_PERF_H */
