/* Whistler-CPU performance counter driver. CSR numbers are immediates of the CSR
 * instructions, so each counter has its own case. */
#include "wh_perf.h"

#define WH_PERF_CASES(op) \
  op(3) op(4) op(5) op(6) op(7) op(8) op(9) op(10)

#define WH_EVENT_CSR(n)   (WH_CSR_MHPMEVENT3 + (n) - 3)
#define WH_COUNTER_CSR(n) (WH_CSR_MHPMCOUNTER3 + (n) - 3)

/* Every counter: CY, IR and HPM3..31 (bit 1, TM, is read-only zero). */
#define WH_COUNTER_ALL    0xFFFFFFFDUL
#define WH_TOPDOWN_COUNTERS 4

static int valid_counter(unsigned counter)
{
  return counter >= WH_HPM_FIRST && counter < WH_HPM_FIRST + WH_HPM_COUNTERS;
}

int wh_perf_program(unsigned counter, unsigned event)
{
  if (!valid_counter(counter) || event >= WH_EV_COUNT) {
    return -1;
  }
  wh_csr_set(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_HPM(counter));
  switch (counter) {
#define WH_PROGRAM_CASE(n) \
  case n: wh_csr_write(WH_EVENT_CSR(n), event); break;
    WH_PERF_CASES(WH_PROGRAM_CASE)
#undef WH_PROGRAM_CASE
  default: return -1;
  }
  return 0;
}

int wh_perf_write(unsigned counter, uint64_t value)
{
  switch (counter) {
#define WH_WRITE_CASE(n) \
  case n: wh_csr_write(WH_COUNTER_CSR(n), value); break;
    WH_PERF_CASES(WH_WRITE_CASE)
#undef WH_WRITE_CASE
  default: return -1;
  }
  return 0;
}

int wh_perf_start(unsigned counter)
{
  if (wh_perf_write(counter, 0) != 0) {
    return -1;
  }
  wh_csr_clear(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_HPM(counter));
  return 0;
}

int wh_perf_stop(unsigned counter)
{
  if (!valid_counter(counter)) {
    return -1;
  }
  wh_csr_set(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_HPM(counter));
  return 0;
}

uint64_t wh_perf_read(unsigned counter)
{
  switch (counter) {
#define WH_READ_CASE(n) \
  case n: return wh_csr_read(WH_COUNTER_CSR(n));
    WH_PERF_CASES(WH_READ_CASE)
#undef WH_READ_CASE
  default: return 0;
  }
}

int wh_topdown_begin(struct wh_topdown *td, unsigned first)
{
  static const unsigned events[WH_TOPDOWN_COUNTERS] = {
    WH_EV_TD_DISP_RECOVERY, WH_EV_TD_FRONTEND, WH_EV_TD_MEMORY, WH_EV_TD_CORE
  };
  unsigned long run_mask = WH_COUNTER_CY | WH_COUNTER_IR;
  if (!valid_counter(first) || !valid_counter(first + WH_TOPDOWN_COUNTERS - 1)) {
    return -1;
  }
  td->first = first;
  td->inhibit = wh_perf_inhibit_swap(WH_COUNTER_ALL);
  for (unsigned i = 0; i < WH_TOPDOWN_COUNTERS; i++) {
    wh_perf_program(first + i, events[i]);
    wh_perf_write(first + i, 0);
    run_mask |= WH_COUNTER_HPM(first + i);
  }
  td->start_cycles = wh_perf_cycles();
  td->start_instret = wh_perf_instret();
  /* Open the window once these stores have drained (a load after FENCE W,R waits for it):
   * the measured code starts with an empty store queue. */
  __asm__ volatile ("fence w, r" ::: "memory");
  (void)*(volatile uint64_t *)&td->start_instret;
  wh_perf_inhibit_swap(td->inhibit & ~run_mask);
  return 0;
}

int wh_topdown_end(struct wh_topdown *td)
{
  uint64_t disp_rec;
  uint64_t ok;
  wh_perf_inhibit_swap(WH_COUNTER_ALL);
  td->cycles = wh_perf_cycles() - td->start_cycles;
  td->retiring = wh_perf_instret() - td->start_instret;
  disp_rec = wh_perf_read(td->first);
  td->frontend = wh_perf_read(td->first + 1);
  td->memory = wh_perf_read(td->first + 2);
  td->core = wh_perf_read(td->first + 3);
  td->bad_spec = disp_rec - td->retiring;
  td->backend = td->memory + td->core;
  td->slots = disp_rec + td->frontend + td->backend;
  /* A zero cycle count divides by one instead (C leaves division by zero undefined); the
   * divisor is formed without a branch, so the program's path never depends on a counter. */
  td->width = td->slots / (td->cycles + (uint64_t)(td->cycles == 0));
  ok = (uint64_t)(td->width * td->cycles == td->slots);
  ok &= (uint64_t)(td->width - 1 < 8);
  ok &= (uint64_t)(disp_rec >= td->retiring);
  wh_perf_inhibit_swap(td->inhibit);
  return (int)ok;
}

uint64_t wh_topdown_permille(const struct wh_topdown *td, uint64_t category_slots)
{
  /* Without slots the result is 0: the divisor becomes 1 without a branch (C leaves division
   * by zero undefined). */
  return (category_slots * 1000) / (td->slots + (uint64_t)(td->slots == 0));
}
