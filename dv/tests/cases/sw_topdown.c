// The software driver of sw/ on the core: wh_topdown_begin() programs mhpmcounter7..10 with
// the top-down events and opens a window, a kernel runs (a data-dependent branch on a
// 16-bit Galois LFSR, loads spread over 16 KiB, divides), wh_topdown_end() closes it and
// computes the breakdown. The bench prints the wh_perf block: td_cycles, then the slots
// retiring, of bad speculation, front-end bound, memory bound and core bound; aux0 = the
// slots per cycle the driver derived, aux1 = its verdict (1: the categories add up to a whole
// number of slots a cycle), aux2 = retiring in units of 0.1 %. make's check (topdown.<config>)
// fails unless the verdict is 1, the categories add up to the configuration's dispatch width
// times the cycles and the slots per cycle are that width.
// Then wh_perf_start() and wh_perf_stop() on mhpmcounter3 counting retired instructions
// (the register page, "Counter overflow (Sscofpmf)"): preset to 2^40, started (cleared, then
// counting), a loop runs, stopped, the loop runs again. The counter must hold the same value
// before and after the second loop, be less than the preset, at most minstret's advance from
// before the start to after the stop and within SLACK of it, and at least the loop's own
// instructions; the driver must refuse counter numbers outside 3..10. The block's
// "branches" field (8) is that verdict (1: every check holds), "mispredicts" (9) the
// instructions counted; make's check (topdown.<config>) fails unless the verdict is 1.
// Nothing here branches on or returns a counter value: Spike's counters and those of the
// reference model alone differ, and the commit logs must match.
#include <stdint.h>

#include "wh_perf.h"

#define ITERATIONS 1024
#define WORDS 2048
// Instructions of the start and stop calls that minstret counts and the counter may not.
#define SLACK 64
#define LOOP_WORDS 256

volatile uint64_t wh_perf[16] __attribute__((aligned(64)));

static uint64_t data[WORDS];
static volatile uint64_t sum_sink;  // keeps the loops' adds

static uint64_t kernel(void) {
  uint64_t lfsr = 0xace1;
  uint64_t acc = 1;
  for (uint64_t i = 0; i < ITERATIONS; i++) {
    uint64_t bit = lfsr & 1;
    lfsr >>= 1;
    if (bit) {
      lfsr ^= 0xb400;
      acc += data[(lfsr * 7) & (WORDS - 1)];
    } else {
      acc ^= (acc + i) / ((i & 7) + 1);
    }
    data[i & (WORDS - 1)] = acc;
  }
  return acc;
}

// At least LOOP_WORDS x 3 instructions retire here (a load, an add and a loop branch each).
static uint64_t sum_loop(void) {
  uint64_t sum = 0;
  for (uint64_t i = 0; i < LOOP_WORDS; i++) {
    sum += ((volatile uint64_t *)data)[i];
  }
  return sum;
}

// 1 when every start and stop check of the header holds; the count in *counted.
static uint64_t start_stop_check(uint64_t *counted) {
  const uint64_t preset = 1ULL << 40;
  uint64_t bad = 0;
  bad |= (uint64_t)(wh_perf_program(3, WH_EV_INSTRET) != 0);
  bad |= (uint64_t)(wh_perf_write(3, preset) != 0);
  uint64_t instret0 = wh_perf_instret();
  bad |= (uint64_t)(wh_perf_start(3) != 0);
  uint64_t sum = sum_loop();
  bad |= (uint64_t)(wh_perf_stop(3) != 0);
  uint64_t instret1 = wh_perf_instret();
  uint64_t count = wh_perf_read(3);
  sum += sum_loop();
  uint64_t kept = wh_perf_read(3);
  uint64_t advance = instret1 - instret0;
  uint64_t ok = (uint64_t)(kept == count);
  ok &= (uint64_t)(count < preset);
  ok &= (uint64_t)(count <= advance);
  ok &= (uint64_t)(count + SLACK >= advance);
  ok &= (uint64_t)(count >= 3 * LOOP_WORDS);
  // Counter numbers outside mhpmcounter3..10 are refused and read as 0.
  bad |= (uint64_t)(wh_perf_start(11) != -1);
  bad |= (uint64_t)(wh_perf_stop(2) != -1);
  bad |= (uint64_t)(wh_perf_program(11, WH_EV_INSTRET) != -1);
  bad |= (uint64_t)(wh_perf_write(2, 0) != -1);
  bad |= (uint64_t)(wh_perf_read(11) != 0);
  *counted = count;
  sum_sink = sum;
  return ok & (uint64_t)(bad == 0);
}

int main(void) {
  struct wh_topdown td;
  for (uint64_t i = 0; i < WORDS; i++) {
    data[i] = i * 0x9e3779b97f4a7c15ULL;
  }
  if (wh_topdown_begin(&td, 7) != 0) {
    return 1;
  }
  uint64_t acc = kernel();
  int ok = wh_topdown_end(&td);
  wh_perf[0] = td.cycles;
  wh_perf[1] = td.retiring;
  wh_perf[4] = ITERATIONS;
  wh_perf[5] = td.width;
  wh_perf[6] = (uint64_t)ok;
  wh_perf[7] = wh_topdown_permille(&td, td.retiring);
  wh_perf[10] = td.cycles;
  wh_perf[11] = td.retiring;
  wh_perf[12] = td.bad_spec;
  wh_perf[13] = td.frontend;
  wh_perf[14] = td.memory;
  wh_perf[15] = td.core;
  uint64_t counted;
  wh_perf[8] = start_stop_check(&counted);
  wh_perf[9] = counted;
  // The kernel's result is checked; the counters are checked by make from the block.
  return acc == 0 ? 2 : 0;
}
