ROB, commit and traps
=====================

``wh_rob`` (``rtl/rob/``) holds every instruction from dispatch to retirement, retires up to
CommitWidth instructions a cycle in program order, takes exceptions and interrupts precisely
at the head, executes the system instructions that need no execution unit, and owns the
machine and supervisor CSRs. Each half of a macro-op pair has its own entry and retires as a
separate instruction ("Macro-op Scheduling and Execution", section 6.3), so an exception or an
interrupt between the two halves is precise.

Interfaces
----------

=======================  ===================================================================
``alloc_i``              ``wh_rob_alloc_if.rob``: up to DecodeWidth entries a cycle
``exec_complete_i``      ``wh_complete_if.rob`` (N=4): ALU0, ALU1, BRU, MDU
``lsu_complete_i``       ``wh_complete_if.rob`` (N=3): load pipe 0, load pipe 1, store/AMO
``commit_o``             ``wh_commit_if.rob``: retirement, ``head_id``/``head_valid``
``flush_o``              ``wh_flush_if.commit``: drives ``flush_all``; sees ``br_kill``
``redirect_o``           ``wh_redirect_if.source``: commit redirect to fetch
``csr_i``                ``wh_csr_if.csr``: CSR access from the MDU port
``ctrl_o``               ``wh_ctrl_if.csr``: privilege, translation, grouping switch, fences
``hpm_o``                ``wh_hpm_if.csr``: counters and selectors in ``wh_hpm``
``sys_i``                ``wh_sys_if.core``: interrupt lines, time, hart id, status
``trace_o``              ``wh_trace_if.rob``: registered commit trace
``prf_o``                ``wh_prf_read_if.reader`` (N=CommitWidth): retiring values
``store_i``              ``wh_store_info_if.rob``: memory write of the retiring store
``perf_o``               ``wh_perf_if.source``: EV_INSTRET, EV_EXCEPTION, EV_INTERRUPT,
                         EV_CYCLES
=======================  ===================================================================

Submodules: ``wh_rob_core`` (entries, pointers, done bits, exception record), ``wh_trap``
(commit decision), ``wh_csr_file`` (CSRs, privilege, trap entry and return state),
``wh_rob_trace`` (trace register); ``wh_csr_pkg`` holds the CSR field positions and masks.

Structures and sizes
--------------------

==============================  ======================  ======================
Structure                       vision-host             bringup-min
==============================  ======================  ======================
Entries                         128                     24
Entry RAM banks (wh_ram_2p)     4 x 32 x 145 bits       2 x 12 x 140 bits
Done bits (flops)               128                     24
Oldest exception record         1 (id, cause, tval)     1
Retirements per cycle           4                       2
==============================  ======================  ======================

Entry ``i`` lives in bank ``i mod CommitWidth``: the DecodeWidth consecutive entries of an
allocation and the CommitWidth consecutive entries at the head each touch every bank once, so
each bank needs one write and one read port. The RAM holds the static record
(``rob_alloc_t``); completion state is kept in flops: a done bit per entry and one record of
the oldest reported exception or refetch request (instead of a cause and a value per entry).
A report replaces the record when it is older; a branch kill clears a younger record; a flush
clears it.

Pipeline and timing
-------------------

* Allocation in cycle C (``alloc_i.ready`` when at least DecodeWidth entries are free, from the
  registered count). The entry's done bit is set at once for FU_SYS uops and fetch or decode
  exceptions.
* Completion reported in cycle C sets done at the end of C; the entry can retire in C+1.
* The banks are read every cycle at the CommitWidth entries from the next head, so the head
  slots come from RAM outputs registered at the start of the cycle; a write to an entry read
  in the same cycle is forwarded through a bypass register.
* Retirement and the trap decision of a cycle are combinational from the head slots; traps,
  returns, refetches and serialising instructions with side effects raise ``flush_all`` and
  ``redirect_o`` in that cycle, and the CSR updates take effect at its end.
* ``ctrl_o.fence_i`` and ``ctrl_o.sfence_vma`` pulse in the cycle after the flush.
* ``trace_o`` is registered: it shows in C+1 what retired or trapped in C.

Commit rules
------------

A run of done instructions retires from slot 0, ending at the first instruction that is not
done, has an exception or a refetch request, is a system or CSR instruction, or is a second
store. The following are handled only in slot 0, alone:

* Interrupt (``mip & mie``, enabled by ``mstatus.MIE``/``SIE`` and privilege, delegated by
  ``mideleg``; priority MEI, MSI, MTI, SEI, SSI, STI, machine level first): taken before slot 0,
  whether or not slot 0 is done, except when slot 0 is a load or store: a memory access at the
  head may already be under way to a device, so the interrupt is taken after it retires and
  the access is never performed twice. Between the retirement of a pair's head and its tail
  this gives ``mepc`` = the tail; the tail re-executes alone after the handler.
* Exception: the recorded cause and value, or the fetch/decode cause with ``tval`` = the
  instruction encoding for illegal instructions and the pc for fetch faults. An illegal
  instruction reported by an execution unit (a CSR access) also gets the encoding as
  ``tval``, which the unit does not have.
* ECALL (cause 8/9/11 by privilege, tval 0), EBREAK (tval = pc), MRET (M only), SRET (S with
  TSR clear, or M), DRET (illegal: no debug mode), WFI (illegal in U, or below M with TW),
  SFENCE.VMA (illegal in U, or in S with TVM).
* Refetch (ordering violation): flush and restart at the instruction, which does not retire.
* CSR instruction: illegal if the access was (recorded at execute); otherwise it retires, the
  pending write is applied, and a write flushes and restarts after it.
* FENCE.I: retires, flushes, restarts after it, pulses ``ctrl_o.fence_i``.
* SFENCE.VMA: retires, flushes, restarts after it, pulses ``ctrl_o.sfence_vma`` with the
  filters: rename places the registers of ``rs1`` and ``rs2`` in the entry's ``rd_preg`` and
  ``old_preg``, commit reads them through ``prf_o`` ports 0 and 1; a filter is used when its
  register is not x0.
* WFI: retires once ``mip & mie`` is not zero; before that ``sys_i.wfi_sleep`` is high and
  nothing retires. FENCE retires, flushes and restarts after it (a serialising no-op: no
  younger instruction has executed before it).

Trap entry (to S when the privilege is below M and the cause is delegated): ``xepc`` = pc,
``xcause``, ``xtval``, ``xPIE`` = ``xIE``, ``xIE`` = 0, ``xPP`` = privilege; the target is
``xtvec`` base, plus 4 x cause for an interrupt in vectored mode. MRET/SRET restore the
privilege from ``xPP``, ``xIE`` from ``xPIE``, set ``xPIE``, set ``xPP`` to U, and clear
``MPRV`` when leaving M.

Flush behaviour
---------------

``br_kill`` (from execute): the tail moves to ``br_rob_id + 1`` in that cycle; completions of
younger entries in that cycle are ignored; allocation is ignored. ``flush_all`` (from this
unit): the buffer is emptied after this cycle's retirements; completions are ignored; the
pending CSR access is dropped.

The register file holds every retiring value by the time the entry is done (the completion is
reported no earlier than the register write), which the trace relies on.

Performance events
------------------

EV_CYCLES (1 every cycle), EV_INSTRET (retirements), EV_EXCEPTION, EV_INTERRUPT.

Not built yet and known limits
------------------------------

* Debug mode: ``sys_i.debug_req`` is ignored and ``halted`` is low; dcsr, dpc and dscratch0
  hold their values but are accessible only in debug mode, which is never entered, so they
  raise illegal instruction like the specification requires outside debug mode.
* Trace ``slot_itype`` of a conditional branch is inferred from the next instruction in the
  head window; without a visible successor (the last retiring slot of a full group, or a
  successor not yet dispatched) the branch is reported as not taken, which is wrong when it
  was taken. The completion report carries no branch direction.
* ``tval`` of an instruction fetch fault is the instruction's pc, also for an instruction
  that crosses into a faulting page (the address of its second half would be exact).
* The commit decision and the redirect are combinational from the head slots in one cycle.
* FENCE.I: the refetch starts in the flush cycle; the instruction cache invalidates and the
  LSU starts its data-cache clean on the ``ctrl_o.fence_i`` pulse of the next cycle, and the
  ROB does not wait for the clean to finish. The refill of the new code is ordered after the
  write-back only by the memory latency, not by a handshake (a "clean done" input that holds
  the refetch is the proposed fix).
