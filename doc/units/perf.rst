Performance monitor
===================

``wh_hpm`` (``rtl/perf/``) implements ``mcycle``, ``minstret`` and HpmCounters (8)
programmable counters ``mhpmcounter3`` .. ``mhpmcounter10`` with their selectors
``mhpmevent3`` .. ``mhpmevent10``. Every unit drives a ``wh_perf_if`` vector with the per-cycle
increment (0..CommitWidth) of the events it owns; ``wh_core`` adds the vectors event by event
into ``events_i``. ``wh_topdown`` (same folder) owns the top-down slot events.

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
the place of that cycle's increment. The increment of cycle C (the selected event's value,
already filtered by ``mcountinhibit``, the selector's privilege bits and a write of the
counter in C) is registered and added in C+1, so that neither the commit decision nor any
event source reaches a 64-bit adder in its own cycle; a read returns the counter register
plus its pending increment (the same adder), which is the value the counter would have had
with the events added in their own cycle, so reads and writes behave as before. A counter
that wraps sets its OF bit, and raises the overflow interrupt, one cycle after the events
that wrapped it. A selector written with a value that names no event is
stored as 0 (counts nothing). The monitor answers for the machine counters (0xB00..0xB1F), the
user aliases (0xC00..0xC1F except ``time``, which the CSR file answers from the platform) and
the selectors (0x323..0x33F); counters and selectors 11..31 read zero and ignore writes. The
CSR file applies the privilege and ``mcounteren``/``scounteren`` checks before a read.

The event numbers are the values of ``wh_pkg::perf_event_e``; ``doc/registers.rst`` lists
them and ``sw/include/wh_csr.h`` gives them to software.

Structures
----------

Ten 64-bit counters and eight 7-bit selectors with their OF, MINH, SINH and UINH bits in
flops, one 64-bit incrementer per counter. The same in both configurations. Counter-overflow
interrupts and privilege-mode filters (Sscofpmf): the register reference.

Top-down slot accounting (wh_topdown)
-------------------------------------

``wh_topdown`` classifies the DecodeWidth dispatch slots of every cycle into dispatched,
recovery, front-end bound, memory bound and core bound (definitions and formulas: the register
reference, "Top-down accounting"). It reads only signals that already pass between units in
``wh_core``:

.. list-table::
   :header-rows: 1

   * - Input
     - Source
     - Use
   * - ``decode_valid_i``, ``decode_ready_i``
     - ``wh_decode_if`` (slot 0 valid, ready)
     - rename holds instructions; rename took the last of its group this cycle
   * - ``dispatch_i``
     - ``wh_rob_alloc_if.valid``
     - slots dispatched (rename writes the ROB only when it takes a run)
   * - ``br_kill_i``, ``flush_all_i``
     - ``wh_flush_if``
     - start of a recovery
   * - ``head_valid_i``, ``head_mem_i``, ``head_retire_i``
     - ``wh_commit_if`` (head valid, ``is_load[0]`` or ``is_store[0]``, ``valid[0]``)
     - the ROB head waits on a memory access
   * - ``lsq_stall_i``
     - rename's ``EV_LSQ_FULL`` increment
     - rename waits for load or store queue entries

Per cycle: n dispatched slots (0..W) and W - n empty ones. A recovery flag is set by a kill or
flush and cleared in the first cycle in which rename holds an instruction (decode drops its
group on either, so that instruction is of the new path). The empty slots of a cycle are
recovery slots when the cycle has a kill or flush or the flag is set and rename holds nothing;
otherwise front-end bound when rename holds nothing or takes the last slots of its group;
otherwise (rename holds instructions it did not take) memory bound when the head waits on a
load or store or rename waits on the LQ or SQ, core bound if not. The five counts (and their
sum ``EV_TD_DISP_RECOVERY``) are registered before they reach the counters: the slots of cycle
C reach the monitor in C+1 and its counters in C+2. Exactly one category takes the empty slots, so the five add up to W each
cycle; the bound checker (``dv/assertions/perf/``) asserts that every cycle, that rename
dispatches nothing in a kill or flush cycle, and covers each category.

Structures: a recovery flag and five 3-bit registers; a popcount of the dispatch slots.

Limits of the classification, as built: the slots left after rename splits a group (a
serialising instruction ends its run) are counted front-end bound in the cycle rename takes
them; a stall with the ROB head on a load is memory bound whatever resource stopped rename.
