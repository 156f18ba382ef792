# Debug ROM read by the hart's loads (debug unit page, "Debug memory region"): in phase 1 the
# bench's debugger (wh_debug_dmrom_test) reads the ROM words with program-buffer loads and
# checks them against what the page says the ROM does; then the program ends. Spike: compared
# up to the first debug-mode entry.
#include "test_macros.h"
#include "debug_macros.h"

  .option norvc
  .section .text.init
  .globl _start
_start:
  li    s11, 0
  DBG_PHASE(1)
  PASS

TOHOST_BLOCK
