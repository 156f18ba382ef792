# Instruction refills whose AXI read burst ends early (integration guide, "Bus errors"; the
# bus interface unit's page, "Errors": the BIU ends such a burst at the beat with the early
# RLAST and reports a protocol error). The program declares to the bench three lines whose
# read bursts get RLAST on beat 1, 0 or 2 and no beat after it; each is fetched by a JALR
# (its demand refill is malformed), then by falling through from the line before it (its
# next-line prefetch is malformed, then its demand refill), and must take an instruction
# access fault (axi_rlast_fetch.h). The lines are never installed (the reference model
# faults on every access to them). Spike cannot see the faults: from wh_spike_until_begin on
# only the reference model checks the run.
#include "test_macros.h"
#include "mem_test.h"

  WH_AXI_PROT_LINE(rlast1, bad0)
  WH_AXI_PROT_LINE(rlast0, bad1)
  WH_AXI_PROT_LINE(rlast2, bad2)

#include "axi_rlast_fetch.h"
