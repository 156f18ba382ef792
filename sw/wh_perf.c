/* Whistler-CPU performance counter driver. CSR numbers are immediates of the CSR
 * instructions, so each counter has its own case. */
#include "wh_perf.h"

#define WH_PERF_CASES(op) \
  op(3) op(4) op(5) op(6) op(7) op(8) op(9) op(10)

#define WH_EVENT_CSR(n)   (WH_CSR_MHPMEVENT3 + (n) - 3)
#define WH_COUNTER_CSR(n) (WH_CSR_MHPMCOUNTER3 + (n) - 3)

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

int wh_perf_start(unsigned counter)
{
  if (!valid_counter(counter)) {
    return -1;
  }
  switch (counter) {
#define WH_CLEAR_CASE(n) \
  case n: wh_csr_write(WH_COUNTER_CSR(n), 0); break;
    WH_PERF_CASES(WH_CLEAR_CASE)
#undef WH_CLEAR_CASE
  default: return -1;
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
