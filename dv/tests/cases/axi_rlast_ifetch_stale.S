# Instruction refills whose AXI read burst ends early with the burst's remaining beats after
# it (integration guide, "Bus errors"; the bus interface unit's page, "Errors": the BIU ends
# such a burst at the beat with the early RLAST and reports a protocol error; a beat that
# arrives before its ID's next AR has been accepted is dropped with a protocol-error record).
# The program declares to the bench three lines whose read bursts get RLAST on beat 1, 0 or 2
# and then their remaining beats; each is fetched by a JALR, then by falling through from
# the line before it, and must take an instruction access fault (axi_rlast_fetch.h); the next
# refills must get their own beats (the bench fails a run in which an AR's ID still has beats
# to come). The lines are never installed (the reference model faults on every access to
# them). Spike cannot see the faults: from wh_spike_until_begin on only the reference model
# checks the run.
#include "test_macros.h"
#include "mem_test.h"

  WH_AXI_PROT_LINE(rlast1_tail, bad0)
  WH_AXI_PROT_LINE(rlast0_tail, bad1)
  WH_AXI_PROT_LINE(rlast2_tail, bad2)

#include "axi_rlast_fetch.h"
