Performance monitor
===================

``wh_hpm`` (``rtl/perf/``) implements ``mcycle``, ``minstret`` and HpmCounters (8)
programmable counters ``mhpmcounter3`` .. ``mhpmcounter10`` with their selectors
``mhpmevent3`` .. ``mhpmevent10``. Every unit drives a ``wh_perf_if`` vector with the per-cycle
increment (0..CommitWidth) of the events it owns; ``wh_core`` ORs the vectors (each event has
one owner) into ``events_i``.

Interfaces
----------

* ``csr_i`` (``wh_hpm_if.hpm``): read of the address ``rd_addr`` in the same cycle
  (``rd_data``, ``rd_hit``), a write ``wr_valid``/``wr_addr``/``wr_data`` applied at the end of
  the cycle (the CSR file raises it when the CSR instruction commits), ``instret`` (the
  retirements of the cycle) and ``inhibit`` (``mcountinhibit``, held in the CSR file; all ones
  in debug mode when ``dcsr.stopcount`` is set, which stops every counter).
* ``events_i`` (``wh_perf_if.monitor``): merged increments.

Function and timing
-------------------

Each cycle ``mcycle`` adds 1, ``minstret`` adds ``instret``, and counter N adds the increment
of the event ``mhpmeventN`` names, each unless its ``mcountinhibit`` bit is set. A write takes
the place of that cycle's increment. A selector written with a value that names no event is
stored as 0 (counts nothing). The monitor answers for the machine counters (0xB00..0xB1F), the
user aliases (0xC00..0xC1F except ``time``, which the CSR file answers from the platform) and
the selectors (0x323..0x33F); counters and selectors 11..31 read zero and ignore writes. The
CSR file applies the privilege and ``mcounteren``/``scounteren`` checks before a read.

The event numbers are the values of ``wh_pkg::perf_event_e``; ``doc/registers.rst`` lists
them and ``sw/include/wh_csr.h`` gives them to software.

Structures
----------

Ten 64-bit counters and eight 6-bit selectors in flops, one 64-bit incrementer per counter.
The same in both configurations.

Not built yet
-------------

Counter overflow interrupts (Sscofpmf) and privilege-mode filtering of events.
