# Data refills whose AXI read burst is missing RLAST on its last beat and has an extra beat
# with RLAST after it, while refills of good lines and fetches are in flight (integration
# guide, "Bus errors"; the bus interface unit's page, "Errors": the BIU ends the burst at its
# last beat as a protocol error, and a beat that arrives before its ID's next AR has been
# accepted is dropped with a protocol-error record). Every read of the page `bad_page` is so
# malformed: its loads take load access faults (the reference model faults on the page's
# lines), and the good loads and fetches around them must get their own data and no fault
# (axi_rlast_loads.h); the bench fails a run in which an AR's ID still has beats to come.
# Spike cannot see the faults: from wh_spike_until_begin on only the reference model checks
# the run.
#include "test_macros.h"
#include "mem_test.h"
#include "axi_rlast_loads.h"

  WH_AXI_PROT_PAGE(rlast_late, bad_page)
