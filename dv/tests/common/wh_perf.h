/* Measurement helpers of the C programs: the region between perf_begin() and perf_end() is
   bracketed by reads of mcycle and minstret, with mhpmcounter3/4 programmed to count pairs
   formed and pairs refused (wh_pkg event numbers 9 and 10) and mhpmcounter5/6 to count branches
   resolved and mispredicted (event numbers 6 and 7). The deltas go into wh_perf, which the bench
   prints after the run. Around the region, a top-down window (wh_perf[10..15]) stops and starts
   every counter with one mcountinhibit write each, with mhpmcounter7..10 counting dispatched
   plus recovery slots, front-end, memory and core bound slots (event numbers 59, 56, 57, 58):
   it reports the window's cycles, retiring slots (retirements), bad speculation (dispatched plus
   recovery minus retired), front-end, memory and core bound slots. */
#ifndef WH_PERF_H
#define WH_PERF_H

#include <stdint.h>

#include "wh_topdown.h"

#define WH_EV_MOP_PAIRED 9
#define WH_EV_MOP_REFUSED 10
#define WH_EV_BR_RESOLVED 6
#define WH_EV_BR_MISPREDICT 7

/* The four events of the region's counters (block fields pairs, refused, branches,
   mispredicts); a build may name others (make perf's front-end report does). */
#ifndef WH_PERF_EVENT3
#define WH_PERF_EVENT3 WH_EV_MOP_PAIRED
#endif
#ifndef WH_PERF_EVENT4
#define WH_PERF_EVENT4 WH_EV_MOP_REFUSED
#endif
#ifndef WH_PERF_EVENT5
#define WH_PERF_EVENT5 WH_EV_BR_RESOLVED
#endif
#ifndef WH_PERF_EVENT6
#define WH_PERF_EVENT6 WH_EV_BR_MISPREDICT
#endif

#define WH_READ_CSR(name)                          \
  ({                                               \
    uint64_t v_;                                   \
    __asm__ volatile("csrr %0, " #name : "=r"(v_)); \
    v_;                                            \
  })

#define WH_WRITE_CSR(name, v) __asm__ volatile("csrw " #name ", %0" ::"r"((uint64_t)(v)))

volatile uint64_t wh_perf[16] __attribute__((aligned(64)));

static uint64_t wh_perf_start[6];

/* The top-down window's code is one asm statement of fixed size (wh_topdown.h, the same text
   as in the assembly programs' PERF_BEGIN and PERF_END), so that the region's code keeps the
   size and alignment it has without it. */
#define WH_TD_STR_(...) #__VA_ARGS__
#define WH_TD_STR(...) WH_TD_STR_(__VA_ARGS__)

static inline void topdown_begin(void) {
  __asm__ volatile(WH_TD_STR(TOPDOWN_BEGIN) ::: "t0", "t1", "memory");
}

static inline void topdown_end(void) {
  __asm__ volatile(WH_TD_STR(TOPDOWN_END) ::: "t0", "t1", "t4", "memory");
}

static inline void perf_begin(void) {
  WH_WRITE_CSR(mhpmevent3, WH_PERF_EVENT3);
  WH_WRITE_CSR(mhpmevent4, WH_PERF_EVENT4);
  WH_WRITE_CSR(mhpmevent5, WH_PERF_EVENT5);
  WH_WRITE_CSR(mhpmevent6, WH_PERF_EVENT6);
  topdown_begin();
  wh_perf_start[4] = WH_READ_CSR(mhpmcounter5);
  wh_perf_start[5] = WH_READ_CSR(mhpmcounter6);
  wh_perf_start[2] = WH_READ_CSR(mhpmcounter3);
  wh_perf_start[3] = WH_READ_CSR(mhpmcounter4);
  wh_perf_start[1] = WH_READ_CSR(minstret);
  wh_perf_start[0] = WH_READ_CSR(mcycle);
}

static inline void perf_end(uint64_t units) {
  uint64_t cycles = WH_READ_CSR(mcycle);
  uint64_t instret = WH_READ_CSR(minstret);
  uint64_t pairs = WH_READ_CSR(mhpmcounter3);
  uint64_t refused = WH_READ_CSR(mhpmcounter4);
  uint64_t branches = WH_READ_CSR(mhpmcounter5);
  uint64_t mispredicts = WH_READ_CSR(mhpmcounter6);
  wh_perf[0] = cycles - wh_perf_start[0];
  wh_perf[1] = instret - wh_perf_start[1];
  wh_perf[2] = pairs - wh_perf_start[2];
  wh_perf[3] = refused - wh_perf_start[3];
  wh_perf[4] = units;
  wh_perf[8] = branches - wh_perf_start[4];
  wh_perf[9] = mispredicts - wh_perf_start[5];
  topdown_end();
}

#endif
