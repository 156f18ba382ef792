Performance monitor
===================

``wh_hpm`` (``rtl/perf/``) implements ``mcycle``, ``minstret`` and HpmCounters (8)
programmable counters ``mhpmcounter3`` .. ``mhpmcounter10`` with their selectors
``mhpmevent3`` .. ``mhpmevent10``. Every unit drives a ``wh_perf_if`` vector with the per-cycle
increment (0..CommitWidth) of the events it owns; ``wh_core`` gives the twelve vectors to the
monitor as ``events_i``, whose input stage registers each of them and adds them event by event.
``wh_topdown`` (same folder) owns the top-down slot events.

Interfaces
----------

* ``csr_i`` (``wh_hpm_if.hpm``): read of the address ``rd_addr`` in the same cycle
  (``rd_data``, ``rd_hit``), a write ``wr_valid``/``wr_addr``/``wr_data`` applied at the end of
  the cycle (the CSR file raises it when the CSR instruction commits), ``instret`` (the
  retirements of the commit broadcast, decided in the previous cycle), ``inhibit``
  (``mcountinhibit``, held in the CSR file; all ones in debug mode when ``dcsr.stopcount`` is
  set, which stops every counter) and ``priv``.
* ``events_i`` (``perf_inc_t [NumSources-1:0]``): the units' vectors, in any order; a vector
  may come from combinational logic of its unit.

Function and timing
-------------------

Performance events ("Timing rules that cross units" in the architecture document): the
monitor takes every event from flops. An event a unit reports in cycle C is in the input
register in C+1; there the vectors are summed event by event, each counter selects its event
and gates it, and the increment is registered; it is added in C+2. So no kill, commit or unit
logic reaches the sum, and neither the sum nor the selection reaches a 64-bit adder in its own
cycle. The ROB reports retirements, exceptions and interrupts from its commit broadcast (the
cycle after the decision), and the top-down block classifies the slots of a cycle in the next
one, so the gates of an event reported in C are ``mcountinhibit`` and the privilege of C-1:
those of the retiring instruction (the mode filters of Sscofpmf and a ``mcountinhibit`` write
count an instruction as they did when the counter added events in their own cycle).

``mcycle`` adds 1 each cycle, unless inhibited, one cycle after it; ``minstret`` adds
``instret`` (registered, gated by the previous cycle's inhibit bit). A read returns the register
plus its pending (registered) increment, the sum the counter is loaded with, computed before
the address selects a counter, so no event logic is on the read path: a programmable counter
read in cycle R counts every event reported up to R-2 (the events of R-1 are still in the
input register), ``minstret`` every retirement decided up to R-2 and ``mcycle`` every cycle up
to R-1. Each event is counted once; a CSR instruction reads the counters at least three cycles
after the last older retirement (it is selected when the registered head names it and reads
in execute), so ``minstret`` and a counter of ``EV_INSTRET`` count every older instruction. A
write in cycle W replaces: for ``mcycle`` the increment of W; for ``minstret`` the retirements
decided in W (the writing instruction's own); for a programmable counter the events reported
in W-1, W and W+1 (its own retirement is reported in W+1). So an hpm counter counting
``EV_CYCLES`` reads the value written plus R-W-3 (from R = W+3), ``mcycle`` the value written
plus R-W-1 (``make test-rob`` checks both). A counter that wraps sets its OF bit, and raises
the overflow interrupt, two cycles after the events that wrapped it (``mcycle`` and ``minstret`` have no OF bit). A
selector written with a value that names no event is stored as 0 (counts nothing). The monitor
answers for the machine counters (0xB00..0xB1F), the user aliases (0xC00..0xC1F except
``time``, which the CSR file answers from the platform) and the selectors (0x323..0x33F);
counters and selectors 11..31 read zero and ignore writes. The CSR file applies the privilege
and ``mcounteren``/``scounteren`` checks before a read.

The event numbers are the values of ``wh_pkg::perf_event_e``; ``doc/registers.rst`` lists
them and ``sw/include/wh_csr.h`` gives them to software.

Structures
----------

Ten 64-bit counters and eight 7-bit selectors with their OF, MINH, SINH and UINH bits in
flops, one 64-bit incrementer per counter (its sum is also the value read); the input
register, 12 vectors of 60 3-bit increments (2,160 flops; the
bits of events a unit does not own are constant zero and are removed by synthesis where the
unit's outputs are known), the previous two cycles' ``mcountinhibit`` and privilege, and a
3-bit increment register per programmable counter. The same in both configurations. Counter-overflow
interrupts and privilege-mode filters (Sscofpmf): the register reference.

Top-down slot accounting (wh_topdown)
-------------------------------------

``wh_topdown`` classifies the DecodeWidth dispatch slots of every cycle into dispatched,
recovery, front-end bound, memory bound and core bound (definitions and formulas: the register
reference, "Top-down accounting"). It reads only signals that already pass between units in
``wh_core``, and registers all of them at its input, so that the classification of the slots
of cycle C is made in C+1 from flops:

.. list-table::
   :header-rows: 1

   * - Input
     - Source
     - Use
   * - ``decode_valid_i``, ``decode_ready_i``
     - ``wh_decode_if`` (slot 0 valid, ready)
     - RN2's occupancy (decode's handshake fills it); rename was ready (RN2 empty or done)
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

Per cycle: n dispatched slots (0..W) and W - n empty ones. The slots are those of rename's
dispatch stage RN2 (rename unit, "Group handling and timing"). RN2's occupancy is kept from
the registered handshake: a cycle with ready moves decode's group, or nothing, into RN2 for
the next cycle, and a kill or flush empties it (rename takes nothing from decode in either).
A recovery flag is set by a kill or flush and cleared in the first cycle in which RN2 holds an
instruction (decode and rename drop their groups on either, so that instruction is of the new
path; the cycle in which the first new group is still in decode's output register is a
recovery cycle). The empty slots of a cycle are recovery slots when the cycle has a kill or
flush or the flag is set and RN2 holds nothing; otherwise back-end bound when rename was not
ready for decode's input. Rename's ready does not depend on decode's valid and is high
whenever RN2 is empty or takes its last slots, outside kill and flush cycles, so a cycle
without ready is exactly one in which RN2 held instructions it did not take, whether or not
decode offered a group. Back-end bound slots are memory bound when the head waits on a load
or store or rename waits on the LQ or SQ, core bound if not; otherwise (RN2 took all it held
or held nothing, and rename was ready) front-end bound, which includes the first cycle of a
group after a fetch bubble, when the group is in decode's output register and RN2 is empty.
Back-end stalls are classified before the front end, as the register reference's definition
of front-end bound (slots the back end could have taken) asks. The head signals are the
commit broadcast's: the head at the end of the previous cycle and slot 0 of the retirements
decided then, so "the head waits" is judged on the head one cycle before the rename signals
it is combined with. The five counts (and their sum ``EV_TD_DISP_RECOVERY``) of the slots of
cycle C reach the monitor in C+1, which registers them at its input, and its counters in C+3.
Exactly one category takes the empty slots, so the five add up to W each cycle; the bound
checker (``dv/assertions/perf/``) asserts that every cycle, that rename dispatched nothing in a
kill or flush cycle, that no slot is front-end bound in a cycle in which rename was not
ready and that recovery outside a kill or flush cycle counts only while RN2 is empty, and
covers each category, a back-end stall while decode offers nothing and a front-end bound
cycle with a group in decode's output register and RN2 empty.

Structures: the input registers (about 12 flops), an RN2 occupancy flag, a recovery flag; a
popcount of the dispatch slots.

Limits of the classification, as built: the slots left after rename splits a group (a
serialising instruction ends its run) are counted front-end bound in the cycle rename takes
them; a stall with the ROB head on a load is memory bound whatever resource stopped rename.

Verification
------------

``make test-rob`` runs the monitor with the ROB and the CSR file: ``mcountinhibit`` and
``dcsr.stopcount``, the mode filters (retirements counted by the bench in the privilege of
their decision), overflow and LCOFIP, and counter reads in consecutive cycles after a write
(the read and write rules above). The bound checker ``wh_hpm_chk`` asserts that ``mcycle``
read with its pending increment advances by one a cycle, and gives the benches the sum of the
units' vectors of each cycle (``events_now``), which the top-level counter cross-check of every
run and the E-Trace checker compare with the commit stream. ``topdown.<config>``, the
``hpm_events`` and ``csr_nodrain`` programs and ``make perf`` (the TOPDOWN lines) check the
counters at the top level. With the input stage and the registered top-down inputs these ran
and passed: ``make test-rob`` (both configurations), ``topdown.bringup-min``, ``topdown.vision-host``,
``prog.<config>.hpm_events`` and ``prog.<config>.csr_nodrain`` on both configurations, and
``make perf`` (12 targets met, 4 missed, the same four as before the change).
With the top-down block's slots taken at RN2 (RN2 occupancy from decode's handshake,
recovery until RN2 holds a group, back-end bound exactly when rename is not ready), these ran
and passed: ``topdown.bringup-min``, ``topdown.vision-host`` and
``topdown-kernel.vision-host``, each with no cycle in which the counters' increments differ
from the bench classifier's (``TOPDOWN-CLASSIFIER`` line), ``prog.bringup-min.hpm_events``,
and ``make lint``'s Verilator and slang runs on both configurations; ``make perf`` and
``make test-rob`` were not rerun after this change.
