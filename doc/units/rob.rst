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
``br_redirect_i``        ``wh_redirect_if.fetch``: the branch unit's redirect, read for the
                         direction of the killed branch (commit trace)
``csr_i``                ``wh_csr_if.csr``: CSR access from the MDU port
``ctrl_o``               ``wh_ctrl_if.csr``: privilege, translation, grouping switch, fences
``hpm_o``                ``wh_hpm_if.csr``: counters and selectors in ``wh_hpm``
``sys_i``                ``wh_sys_if.core``: interrupt lines, time, hart id; ``halted``
                         (debug mode), ``wfi_sleep``
``dbg_i``                ``wh_dbg_if.hart``: the debug module's halt request and its
                         halt-on-reset qualifier; ``hart_halted`` (debug mode)
``trig_o``               ``trig_set_t``: the address triggers for the load-store unit
                         (enables qualified by privilege, interrupt enables, debug mode)
``trace_o``              ``wh_trace_if.rob``: registered commit trace
``prf_o``                ``wh_prf_read_if.reader`` (N=2): SFENCE.VMA's rs1 and rs2
``store_i``              ``wh_store_info_if.rob``: memory write of the retiring store
``clean_i``              ``wh_dc_clean_if.rob``: the data cache's FENCE.I clean is done
``perf_o``               ``wh_perf_if.source``: EV_INSTRET, EV_EXCEPTION, EV_INTERRUPT,
                         EV_CYCLES
=======================  ===================================================================

Submodules: ``wh_rob_core`` (entries, pointers, done bits, exception record), ``wh_trap``
(commit decision), ``wh_csr_file`` (CSRs, privilege, trap entry and return state; with
``wh_csr_trig``, the trigger module), ``wh_rob_trace`` (trace register); ``wh_csr_pkg`` holds
the CSR field positions and masks and the debug ROM entry addresses.

Structures and sizes
--------------------

==============================  ======================  ======================
Structure                       vision-host             bringup-min
==============================  ======================  ======================
Entries                         128                     24
Entry RAM banks (wh_ram_2p)     4 x 32 x 148 bits       2 x 12 x 143 bits
Done bits (flops)               128                     24
Branch direction bits (flops)   128                     24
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
  slots come from RAM outputs registered at the start of the cycle. An entry written in the
  cycle it was read is not forwarded: its slot is marked not valid for that one cycle and read
  again, so no multiplexer sits between the RAM outputs and the commit decision. Only entries
  done at allocation (system instructions, fetch and decode exceptions) can be held by this,
  by one cycle, when the ROB was empty.
* Commit broadcast: retirement and the trap decision of cycle C are combinational from the
  head slots and registered (``wh_rob``'s broadcast register); every field of ``commit_o``
  shows in C+1 the retirements decided in C, in the same cycle as the ``flush_all`` and the
  commit redirect (with its target) of that decision, so a consumer applies the retirements
  before, or together with, the flush that follows them. ``commit_o.head_id`` and
  ``head_valid`` come from flops: the head at the end of C (after the retirements of C), valid
  when the ROB was not empty (the occupancy and the trigger mark of the head entry are
  registered from their next state), so a head operation of another unit starts no earlier
  than the cycle after its instruction became the head. The per-slot fields are loaded every
  cycle the ROB holds an instruction (they are the head entries of C, retiring or not), so
  ``is_load[0]``/``is_store[0]`` with ``valid[0]`` tell that the head of C did not retire.
  Consumers, as checked at the top level: rename's committed map and free list take the
  broadcast's retirements in the flush cycle before the restore (they already did); the store
  queue keeps a store that commits in the flush cycle; the load queue frees by count; the FTQ
  restarts a commit redirect after the head counted with the broadcast of the same cycle; the
  scheduler's CSR-at-head rule and the load-store unit's head operations compare
  ``head_id``, which was already a flop.
* Retirement and the trap decision of cycle C are combinational from the head slots. A trap,
  return, refetch or serialising instruction with side effects empties the ROB and updates
  the CSRs at the end of C (the interrupt registers one cycle later, below); the units see
  ``flush_all`` and ``redirect_o`` from flops in C+1 (the broadcast cycle), so the commit
  decision does not reach the flush logic of every unit in the same cycle. The gap is safe:
  in C+1 the ROB is empty, so nothing retires and no trap is decided; the ROB ignores the
  reports, allocations and branch kills of C+1, which belong to instructions already
  discarded, and the CSR file the accesses; a head operation of the load-store unit (device
  access, AMO, SC, LR) cannot start for an instruction the decision flushes before it
  executes, because ``commit_o.head_valid`` is held low while slot 0 carries a trigger mark,
  an icount fire or the end of a step (the three cases in which a memory access at the head
  is flushed without retiring; interrupts and halt requests wait for it). Exceptions,
  interrupts, refetches and serialising instructions restart one cycle later than a
  same-cycle broadcast would; a branch mispredict is redirected from execute and does not
  pass through this path.
* The performance monitor registers every unit's events at its input and adds them two
  cycles later (see the performance monitor's page); ``EV_INSTRET``, ``EV_EXCEPTION`` and
  ``EV_INTERRUPT`` and ``hpm_o.instret`` (``minstret``) come from the broadcast register, one
  cycle after the decision; a read returns the register plus the pending increments, so
  software sees the same values (``minstret`` read by a CSR instruction counts every older
  instruction: the access comes at least three cycles after the last older retirement). The
  interrupt registers (``mip``, ``mie``, ``mideleg``, ``stimecmp``) take a CSR write one cycle
  after its commit, from flops; every such write restarts fetch, so no instruction reads or
  is decided in between. An overflow sets OF and LCOFIP one cycle after the events.
* ``ctrl_o.sfence_vma`` pulses in the cycle after the SFENCE.VMA requests the TLB update,
  and the SFENCE.VMA retires with its flush a cycle later (below); ``ctrl_o.fence_i`` pulses
  two cycles after the FENCE.I requests its clean and again two cycles after its retirement,
  the cycle after its flush broadcast (as before the broadcast was registered, the
  invalidation of the instruction cache and the MOP table follows the flush by one cycle).
* ``trace_o`` is registered from the broadcast register: it shows in C+2 what retired or
  trapped in C. The load-store unit's ``store_i`` names the oldest store it has not yet
  marked committed, which in the broadcast cycle C+1 is the store retiring in the broadcast
  (the store of C-1 was marked at the end of C), so the trace takes the memory write from it
  in C+1.

Commit rules
------------

A run of done instructions retires from slot 0, ending at the first instruction that is not
done, has an exception or a refetch request, is a system or CSR instruction, or is a second
store. The following are handled only in slot 0, alone:

* Interrupt (``mip & mie``, enabled by ``mstatus.MIE``/``SIE`` and privilege, delegated by
  ``mideleg``; priority MEI, MSI, MTI, SEI, SSI, STI, machine level first): taken before slot 0,
  whether or not slot 0 is done, except when slot 0 is a load or store: a memory access at the
  head may already be under way to a device, so the interrupt is taken after it retires and
  the access is never performed twice: once the access is done it retires alone and the
  interrupt is taken on its successor in the same decision (as for a WFI), so a run of
  accesses does not hold the interrupt back. Between the retirement of a pair's head and its tail
  this gives ``mepc`` = the tail; the tail re-executes alone after the handler. A legal WFI
  at the head is not interrupted: it retires in the cycle the interrupt is taken, and
  ``mepc`` or ``sepc`` is the instruction after it (privileged specification, "Wait for
  Interrupt": the interrupt is taken on the following instruction), in M and in S.
* Exception: the recorded cause and value, or the fetch/decode cause with ``tval`` = the
  instruction encoding for illegal instructions, and for fetch faults the faulting address:
  the pc, or pc + 2 when only the second half of a 32-bit instruction faulted
  (``exc_upper``; privileged specification, "Machine Trap Value Register"). An illegal
  instruction reported by an execution unit (a CSR access) also gets the encoding as
  ``tval``, which the unit does not have.
* ECALL (cause 8/9/11 by privilege, tval 0), EBREAK (tval = pc; enters debug mode instead
  when ``dcsr.ebreakm``/``ebreaks``/``ebreaku`` is set for the current privilege), MRET (M
  only), SRET (S with TSR clear, or M), DRET (debug mode only, illegal outside), WFI (illegal
  in U, or below M with TW), SFENCE.VMA (illegal in U, or in S with TVM).
* Refetch (ordering violation): flush and restart at the instruction, which does not retire.
  The LSU asks for it with a completion report (``refetch`` = 1) for the load, also when the
  load has already completed on another port (a second report for an entry that is done but
  not retired); the report arrives before the older store that detected the violation
  completes, so the load cannot have retired. A report that arrives in the cycle its entry
  retires is dropped (the record never names a retired entry).
* CSR instruction: it executes at the head (the scheduler selects it only there, with
  younger instructions in flight behind it unless it serialises), so the CSR file's pending
  access is always the head's; ``minstret`` read there counts every older instruction and not
  the CSR instruction itself (the counter is updated at the end of each retirement cycle, and
  the access is made at least two cycles after the last older retirement). An interrupt or a
  halt request is taken before it, whether or not it has executed: the flush drops its
  pending write and it executes again when it is back at the head. Illegal if the access was
  (recorded at execute); otherwise it retires and the pending write is applied; a write that rename marked ``serialize`` (side effects on
  fetch, translation, interrupts or the counters' configuration, see the rename page) also
  flushes and restarts after it; every other access retires without a flush.
* FENCE.I: in two steps at the head. When no data-cache clean is outstanding it requests
  one: ``ctrl_o.fence_i`` pulses (the LSU drains the stores committed before it and sends
  ``OP_FENCE_I``, which writes back every dirty line) and the FENCE.I stays at the head. When
  ``clean_i.done`` has arrived it retires, flushes, restarts after it and pulses
  ``ctrl_o.fence_i`` again: the instruction cache and the MOP pointer table are invalidated
  after the write-back, so lines that fetch refilled while the FENCE.I waited are dropped
  and the refetch reads memory that holds the stored instructions. The second pulse also
  makes the LSU clean once more (nothing is dirty but what later stores wrote); that clean
  stays outstanding until its done, as does the clean of a FENCE.I that an interrupt or a
  halt request flushed while it waited, so the next FENCE.I requests its own clean only after
  it and every request is matched by exactly one done (the LSU joins a request that arrives
  while its clean still waits for the drain, so an overlapping request would get no done of
  its own). Interrupts and halt requests are taken while it waits.
* SFENCE.VMA (all four forms): in two steps at the head, as FENCE.I. It first requests the
  TLB update (``sfence`` to the CSR file, which pulses ``ctrl_o.sfence_vma`` with the
  filters in the next cycle, and the TLBs apply it in that cycle) and stays at the head; two
  cycles after the request it retires, flushes and restarts at the next instruction, so
  every fetch after it is translated with the updated TLBs. Rename places the registers of
  ``rs1`` and ``rs2`` in the entry's ``rd_preg`` and ``old_preg``, commit reads them through
  ``prf_o`` ports 0 and 1 (execute serves them on the MDU port's register-file read ports,
  idle while the SFENCE.VMA is the only instruction in flight); a filter is used when its register is not x0. An interrupt or a
  halt request taken while it waits drops the request; the SFENCE.VMA updates the TLBs again
  when it is back at the head.
* WFI: retires once ``mip & mie`` is not zero or a halt request is pending (at once in debug
  mode), and with the interrupt taken on its successor when an enabled interrupt is pending
  (above); before that ``sys_i.wfi_sleep`` is high and nothing retires.
* FENCE retires without a flush: rename holds the loads it orders until it has retired (see
  the rename page), so nothing after it is fetched again.

Trap entry (to S when the privilege is below M and the cause is delegated): ``xepc`` = pc,
``xcause``, ``xtval``, ``xPIE`` = ``xIE``, ``xIE`` = 0, ``xPP`` = privilege; the target is
``xtvec`` base, plus 4 x cause for an interrupt in vectored mode. MRET/SRET restore the
privilege from ``xPP``, ``xIE`` from ``xPIE``, set ``xPIE``, set ``xPP`` to U, and clear
``MPRV`` when leaving M.

Debug mode
----------

Following the RISC-V debug specification ("RISC-V External Debug Support", version 0.13.2,
sections "Debug Mode", "Single Step", "Core Debug Registers" and chapter "Trigger Module"),
debug mode runs the debug module's ROM: entry jumps to ``DebugHaltAddr`` = ``DebugBase`` +
``DebugHaltOffset`` and an exception in debug mode to ``DebugExceptionAddr`` = ``DebugBase``
+ ``DebugExceptionOffset`` (``wh_cfg_pkg``; ``wh_csr_pkg`` forms the addresses).

Entry (``wh_trap`` action ``ACT_DEBUG``, slot 0, nothing retires, flush and redirect to
``DebugHaltAddr``; the CSR file updates at the end of the cycle):

* Trigger with action 1 (``dcsr.cause`` = 2, the highest-priority cause): an execute trigger
  marked on slot 0, a fired ``icount`` trigger, or a load/store trigger reported by the
  load-store unit as the exception ``EXC_TRIGGER_DEBUG``. ``dpc`` = slot 0.
* Halt request: ``dbg_i.halt_req`` is a level held by the debug module until the hart halts;
  it is registered (``halt_req_q``, set by a request seen outside debug mode, cleared by the
  entry), with ``dcsr.cause`` 5 when ``dbg_i.reset_halt`` qualified it and 3 otherwise. It is
  taken like the highest-priority interrupt at an instruction boundary, also between a
  pair's head and tail, before slot 0 whether or not it is done, except that it waits for a
  memory access at the head to retire (as an interrupt does) and lets a waiting WFI retire
  first (the request wakes it), so ``dpc`` is the instruction after the WFI. A request held
  through reset is registered in the first cycle after reset, long before the first
  instruction can reach the head, so that instruction does not retire (``dpc`` = the boot
  address).
* EBREAK with ``dcsr.ebreakm``/``ebreaks``/``ebreaku`` set for the current privilege:
  ``dpc`` = the EBREAK's pc, ``dcsr.cause`` = 1; no ``mepc``/``mcause`` update.
* Single step (``dcsr.step`` set outside debug mode): after the DRET, only slot 0 may retire
  (``step_one``); when one instruction retired or a trap was taken (``step_done_q``), the
  entry is taken before the next instruction that reaches the head, whatever it is (its
  memory access has not started: the LSU starts one at the head, and the flush of the entry
  cycle stops it). ``dpc`` = that instruction (the trap handler's first instruction after a
  trap), ``dcsr.cause`` = 4 (3 when a halt request is also pending). With ``dcsr.stepie``
  clear no interrupt is taken during the step; with it set an interrupt may be the step's
  event, and a memory access at the head retires together with a pending interrupt (``mepc``
  or ``sepc`` the next instruction), so ``dpc`` is then the handler's first instruction.
* On entry: ``dpc`` = the pc of slot 0, ``dcsr.cause``, ``dcsr.prv`` = the privilege,
  privilege = M, ``sys_i.halted`` and ``dbg_i.hart_halted`` = 1 from the next cycle.

In debug mode: ``dcsr``, ``dpc``, ``dscratch0``, ``dscratch1`` are accessible (illegal
instruction outside); no interrupt, no trigger and no further halt request is taken; WFI
retires at once; an EBREAK (or any breakpoint exception) goes to ``DebugHaltAddr`` again and
every other exception to ``DebugExceptionAddr``, updating no CSR (``ACT_DEBUG_EXC``);
``mstatus.MPRV`` does not apply (``dcsr.mprven`` reads 0); with ``dcsr.stopcount`` set the
CSR file drives every bit of ``hpm_o.inhibit``, so ``mcycle``, ``minstret`` and the hpm
counters stop (the readable ``mcountinhibit`` is unchanged); with ``dcsr.stoptime`` set the
``time`` CSR shows the value it had at the entry (a register that follows the platform's
time while not held; the Sstc comparison keeps the live value, and no interrupt is taken in
debug mode). DRET (``ACT_DRET``) retires, flushes, redirects to ``dpc``, sets the privilege
to ``dcsr.prv`` (clearing ``mstatus.MPRV`` when it is below M) and leaves debug mode
(``halted`` = 0 from the next cycle).

Triggers (registers and rules in the register reference, "Trigger module"). ``wh_csr_trig``
holds the trigger registers and gives the address triggers as ``trig_set_t`` with their
enables already qualified by privilege, ``mstatus.MIE``/``SIE`` (action 0) and debug mode;
each qualifying input changes only with a pipeline flush, so a result computed early stays
valid. Execute triggers are compared in the allocation cycle (``wh_pkg::trig_match`` on
rename's registered pc, DecodeWidth compares) and the result (fire, action) is written into
two flop bits per entry beside the done bits (``wh_rob_core``), so the commit path reads one
bit per slot. A marked entry never retires in a run: at slot 0 it enters debug mode (action
1) before anything else, or, after a step end, a halt request, an ``icount`` fire and an
interrupt that does not wait for a memory access, takes a breakpoint exception (cause 3,
``tval`` = pc) in the first cycle it is at the head, done or not, so a device access at the
head has not started. The load-store unit compares loads and stores in its address stage
(``wh_lsu_trig``) and reports a hit through the ordinary completion as ``EXC_BREAKPOINT``
(``tval`` the address) or ``EXC_TRIGGER_DEBUG``; data triggers (``select`` 1) likewise, from
the store's completion and a load's delayed completion (the debug unit's page, "Trigger
module: data match and the compare rules"). Execute triggers with ``size`` 2 or 3 compare
the instruction's length (``is_rvc``). ``icount``: while it counts, ``step_one``
holds retirement to one instruction a cycle; when the count reaches 0 the fire is pending
(``icount_fire``) and is taken before the next instruction at the head (breakpoint
exception, ``tval`` 0, or debug entry with cause 2), which clears it.

Commit trace: ``slot_itype`` of a conditional branch is 5 (taken) or 4 (not taken) from a
direction bit per entry: the prediction (``br_taken``) written at allocation, replaced by the
branch unit's direction (``br_redirect_i.taken``) when the branch is killed for a
mispredict, so it is exact in every slot, the last retiring one included. ``trap_pc`` is the
pc the trap saves: for a WFI woken by an interrupt or a finished memory access at the head
that retires with an interrupt, the instruction after it (the WFI or the access itself is
shown retired in the same record).

Commit trace of debug mode: an entry is shown as a trap with ``interrupt`` = 1, ``cause`` =
16 + ``dcsr.cause`` (17 EBREAK, 18 trigger, 19 halt request, 20 step, 21 halt on reset:
above every interrupt cause the core implements, so a trace consumer tells them apart), ``tval`` = 0, ``trap_pc`` = ``dpc`` and
``priv`` = the privilege before the entry. The debug program's instructions and the DRET
retire and are traced as usual (``priv`` = M); an exception in debug mode is traced as an
exception (``interrupt`` = 0, its cause and ``tval``) although no CSR changes.

Flush behaviour
---------------

``br_kill`` (from execute): the tail moves to ``br_rob_id + 1`` in that cycle; completions of
younger entries in that cycle are ignored; allocation is ignored. ``flush_all`` (from this
unit, decided in cycle C): the buffer is emptied after the retirements of C; completions of C
set done bits of entries that are then free (overwritten at their next allocation); in C+1
(broadcast) completions, allocations and branch kills are ignored and the pending CSR
access is dropped in both cycles.

The register file holds every retiring value by the time the entry is done (the completion is
reported no earlier than the register write), which the trace relies on.

Performance events
------------------

EV_CYCLES (1 every cycle), EV_INSTRET (retirements), EV_EXCEPTION (also an exception in
debug mode), EV_INTERRUPT. A debug-mode entry counts as neither.

Verification
------------

``make test-rob`` (``dv/unit/rob/``, both configurations, the bound checker
``wh_rob_chk`` on): random allocation, out-of-order completion and branch kills; directed
traps, pairs, interrupts, CSRs and xRET; and the debug cases of ``tb_rob_debug.svh``: halt
request (before an ALU op, between a pair's head and tail, after a load at the head, ending a
WFI), EBREAK into debug mode from U and M and a breakpoint exception from S without
``ebreaks``, single step (one instruction of a full group, a pair's head, a faulting load
followed by the handler's first instruction, interrupts masked with ``stepie`` clear and
taken with it set), DRET (privilege, ``dpc``, ``MPRV``), DRET and debug CSRs illegal outside
debug mode, interrupts, halt requests, exceptions and EBREAK in debug mode, WFI in debug mode,
``stopcount``, the ``dcsr.prv`` WARL rule and the trace of each entry; and the trigger cases
of ``tb_rob_trig.svh``: trigger enumeration (``tselect``, ``tinfo``, disabled out of reset),
the WARL fields of ``mcontrol6`` and ``icount`` (dmode and action 1 from M, select, match,
chain of the last trigger, a foreign type disabling the trigger), execute triggers (equal,
NAPOT, a >= / < chain, a chain with a member off in M, ``m`` clear, M-mode with ``MIE``
clear, the tail of a pair, slot 1 of a completed group, an uncompleted load at the head),
the load/store configuration given to the LSU, a load breakpoint and a load trigger with
action 1 reported through the completion, dmode locking and writing in debug mode, no trigger
in debug mode, an execute trigger with action 1, ``icount`` with action 0 (count 2: two
retire, ``mepc`` the third, ``hit`` set) and action 1, ``dscratch1``, ``stoptime``, a halt
request with ``reset_halt`` (cause 5) and a halt request held through reset (the first
instruction does not retire, ``dpc`` = boot address). The checker asserts
that an entry retires nothing and flushes, no interrupt is taken in debug mode, DRET retires
only in debug mode and at most slot 0 retires during a step. A data-cache model answers each
``ctrl_o.fence_i`` pulse with one ``clean_i.done`` after 3 to 40 cycles and fails on a pulse
while a clean is outstanding; the directed FENCE.I case checks that the restart comes only
after the done of its clean, and a second FENCE.I right behind it waits for the clean of the
first one's retirement (four pulses in all).

Commit broadcast (the monitor of ``tb_rob.sv``, every cycle of every phase): the retirements
of a broadcast are the instructions from the head that ``commit_o.head_id`` named in the
previous cycle, and ``head_id`` is that head moved past them; nothing is broadcast in the
cycle after a flush broadcast (the ROB was empty); a flush broadcast together with the
retirements of its decision is required at least once (a serialising CSR write, a WFI woken
by an interrupt). The bound checker asserts that ``commit_o.valid`` is the previous cycle's
retirement and that no head is offered in the cycle of a flush broadcast. Counter reads with
pending increments (directed phase): ``mhpmcounter3`` counting ``EV_CYCLES`` and ``mcycle``
read in each of six consecutive cycles after a write of each, against the read and write
rules of the performance monitor's page; the mode filters' retirements are counted by the
bench in the privilege of the decision cycle.

With the registered broadcast, ``make test-rob`` passes on both configurations, and at the
top level ``prog.<config>.<program>`` for trap, irq, csr, csr_nodrain, hpm_events, deleg,
wfi_epc, os_kernel, corner_irq_pair and crc on both configurations, ``random.bringup-min.1``
to ``3``, ``random-su.bringup-min.31``, ``reset.bringup-min`` and
``debug.bringup-min.debug_step`` (each with the model, Spike where the program has a log, the
counter cross-check and the E-Trace checker). Not run on it: the rest of ``make test``.

Ordering cases (``order_phase`` in ``tb_rob.sv``): a WFI woken by a machine timer interrupt
in M (pending before and raised while it waits) and by a delegated supervisor external
interrupt in S (the WFI retires, its successor does not, ``mepc``/``sepc`` and the trace's
``trap_pc`` are the next instruction); SFENCE.VMA in its four forms (the TLB pulse and its
filters, then the flush in a later cycle, the next instruction not retired; the checker
asserts the pulse two cycles before the retirement); a refetch request on the store port for
a load already completed on a load port, one cycle later and in the same cycle (the older
store retires, the load does not, fetch restarts at it); CSR writes with and without side
effects and reads; FENCE with an instruction behind it; the direction of taken branches in
the last retiring slot (counted over the random phase, a cover point of the pass condition);
fetch faults on either half (``mtval``).

``dv/unit/rob/cases/debug.S`` is the top-level program of debug mode (halt request from the
bench's debug agent, EBREAK, three single steps over a taken jump, EBREAK and an exception
inside the debug program, ``stopcount``, EBREAK from U). It needs the top-level bench's debug agent
to raise ``debug_req`` (``+debug_req_at``) and a reference model that follows debug mode,
which the bench and the model do not have yet, so the program is not part of the suite.

Not built yet and known limits
------------------------------

* Debug mode has no debug module, abstract commands, program buffer, triggers (``tselect``
  and ``tdata``), ``dscratch1``, ``resethaltreq`` or ``dcsr.nmip``; ``stoptime`` has no effect.
  The debug program lives in main memory and is fetched and cached like any code.
* A halt request waits behind a memory access at the head like an interrupt; a load that
  never completes delays the halt.
* The commit decision is combinational from the head slots in one cycle and reaches the CSR
  file's trap state and the ROB's own pointers in that cycle; the units see it only from the
  broadcast register.
* FENCE.I costs two cleans: the second (from the retirement pulse, which the instruction
  cache needs) finds few dirty lines but still walks every set on the store port, and a
  FENCE.I soon after waits for it.
