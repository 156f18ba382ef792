Test plan
=========

This plan lists the features of Whistler-CPU that the top-level verification environment
checks, the tests and cover points that check each, and what is not run yet. Unit benches of
the hardest units are described in their own unit sections.

Environment
-----------

The bench is native SystemVerilog, run in Verilator (``--binary --timing --assert``). It is
layered and class-based without a methodology library; every class sits in its own file under
``dv/env/`` and is included into the package ``wh_dv_pkg``.

``tb`` (``dv/tb/tb.sv``)
  The bench module. It instantiates ``wh_core`` as ``dut`` with its flat ports, generates the
  400 MHz core clock and the 250 MHz AXI clock, holds both resets for a fixed number of
  cycles, and builds the test class. It is the one place that reads the core's counters by
  hierarchical name (``dut.u_hpm.mcycle_q`` and ``dut.u_hpm.minstret_q``) at the end of a run.

AXI4 slave agent (``wh_axi_slave``)
  Serves the core's 128-bit AXI4 master port from a sparse byte memory loaded from the ELF.
  Read latency is counted in core-clock cycles from the AR handshake to the first R beat
  (default 100, plusarg ``+axi_latency=N``); write responses have their own latency. Every
  channel has random back-pressure (``+axi_stall_pct=N``). Read bursts of different IDs
  are returned out of order (a random ready burst is chosen whenever the R channel is free),
  bursts of one ID stay in order. Address ranges can be given SLVERR or DECERR responses
  (``+axi_slverr=<lo>:<hi>``, ``+axi_decerr=<lo>:<hi>``). Protocol rules (stable payload
  while valid and not ready, WLAST on the last beat, burst type INCR or WRAP, size within the
  bus width) are checked by the agent and fail the run.

Interrupt agent (``wh_irq_agent``)
  Drives ``irq_*`` levels and ``time_i``. ``time_i`` increments once every 10 core cycles.
  A line is raised at a cycle given by ``+irq_<code>_at=<cycle>`` (``code`` is the mcause
  interrupt number: 1, 3, 5, 7, 9, 11) and held for 200 cycles.

Debug agent (``wh_debug_agent``)
  Drives ``debug_req_i`` (quiet by default; ``+debug_req_at=<cycle>`` pulses it). Debug mode
  is not built in the core yet, so no test checks its effect.

Commit monitor (``wh_commit_monitor``)
  Samples the commit trace every core cycle and produces one transaction per retired
  instruction, in slot order, and one trap transaction per trap. The group's store is
  attached to the slot named by ``trace_mem_slot_o``. It checks that valid slots are
  contiguous from slot 0, that ``trace_iretire_o`` equals their number and that the store's
  slot retired.

Reference model (``dv/model/``, package ``wh_model_pkg``)
  A transaction-level RV64IMAC + Zicsr + Zifencei model with M, S and U modes, traps,
  delegation, interrupts, Sv39 translation with hardware A/D update, the CSRs of the design
  (including ``CSR_MWHCTL``, 0x7C0) and the counters. It is stepped once per retired
  instruction and is written from the RISC-V specifications and ``wh_pkg``, not from the RTL.
  Rules where the ISA leaves a choice follow Spike, so the model can be checked against
  Spike first:

  * misaligned loads, stores and AMOs trap (cause 4 or 6, tval = address);
  * ``mtval`` is the PC for ``ebreak``, the instruction bits for an illegal instruction, zero
    for ``ecall``;
  * ``medeleg`` writable bits are 1..9, 12, 13, 15; ``mideleg`` 1, 5, 9; ``mie`` 1, 3, 5, 7,
    9, 11;
  * ``mret``/``sret`` set the previous-privilege field to U;
  * a trap clears the LR reservation.

  Counter reads (``cycle``, ``time``, ``instret``, ``mcycle``, ``minstret``,
  ``hpmcounterN``, ``mhpmcounterN``) and the implementation identifiers (``mvendorid``,
  ``marchid``, ``mimpid``) are compared loosely: the model takes the value the core
  produced and writes it into its own register. In the model-only mode it returns the
  retired-instruction count for every cycle and instret counter, as Spike does (starting at
  5 at the ELF entry, the length of Spike's boot ROM), and zero for ``time``. Hardware A/D update differs from Spike, which raises a page fault when A or D is
  clear; paging programs that run on Spike set A and D in their page tables, and the A/D
  update program is checked by the model only.

Scoreboard (``wh_scoreboard``)
  For each monitor transaction it steps the model and compares PC, instruction bits,
  destination register and value, the store (address, data, size) and, for traps, the cause
  and the trapping PC. Interrupts are taken by the model when and where the core reports
  taking one, after the model checks the interrupt was pending and enabled. The first
  mismatch ends the run with a failure.

Watchdog (``wh_watchdog``)
  Fails the run when nothing retires for ``+hang_cycles=N`` core cycles (default 20000) or
  when the run exceeds ``+max_cycles=N``. The scoreboard fails a trap loop (the same trap at
  the same PC 8 times in a row).

Random instruction streams (``wh_rand_program``)
  Writes a program into the bench memory with ``$urandom`` (fixed seed from ``+seed=N``):
  ALU, shift, W, M operations with dependence chains that form pairs, forward bounded
  branches, jumps, loads and stores of every size in a small aliased region, CSR accesses to
  ``mscratch``/``sscratch``/``mepc``, ecall/ebreak/illegal/misaligned traps served by a
  handler that skips the trapping instruction. Checked by the model only.

Test class (``wh_test``)
  Reads the plusargs, builds and connects the agents, loads the ELF or generates a random
  program, runs to the end and prints the ``RESULT`` line.

Boot and program loading
------------------------

Programs are ELF files linked with ``dv/tests/common/link.ld`` at 0x8000_0000. A short C file
(``dv/tb/wh_elf_loader.c``, DPI-C) reads the ELF's loadable segments, its entry and the
``tohost`` and ``wh_perf`` symbols. The boot stub (``dv/tests/common/boot.S``) is linked at
0x8FFF_F000, inside main memory and above every program; ``boot_addr_i`` points at it. It
leaves the registers exactly as Spike's boot ROM leaves them at the ELF entry (``a0`` = hart
ID 0, ``a1`` = 0x1020, ``t0`` = entry, every other register zero), sets ``CSR_MWHCTL`` bit 0
when the run has grouping off, and jumps to the entry. The bench patches two doublewords of
the stub (``boot_entry`` and ``boot_flags``) before reset.

A run ends when a store to ``tohost`` retires: value 1 passes, any other odd value
``(code << 1) | 1`` fails with that code.

Spike cross-check
-----------------

Every suite program is run on Spike (``--isa=rv64imac_zicsr_zifencei_zicntr_zihpm
--priv=msu --log-commits``). The bench writes its own commit log in Spike's format.
``dv/scripts/spike_compare.py`` compares the two logs from the ELF entry (Spike's boot ROM
lines and the stub's lines are skipped) up to and including the store to ``tohost``: PC,
instruction bits, destination register write, and memory writes where both logs have them.
Counter reads are compared by register number only, and so is every value derived from one:
the script marks the registers and memory bytes written from a counter value and treats an
instruction that may read a marked register (every source field is assumed read) or loads a
marked byte the same way; a store of such a value is compared by address only. A missing
Spike binary fails the run.

``make test-model`` runs every suite program on the model alone (``dv/tb/tb_model.sv``) and
compares its log with Spike's; this is how the model was checked before the bench trusted
it. Random programs are checked by the model only.

Features and tests
------------------

=============================  ==============================================================
Feature                        Tests (``dv/tests/cases/`` unless noted)
=============================  ==============================================================
Integer ALU, immediates        ``alu.S``, ``shift.S``, ``word.S``, random streams
Branches, jumps, calls         ``branch.S``, ``jump.S``, kernels
Loads and stores               ``loadstore.S`` (every size and sign, misaligned traps)
M extension                    ``muldiv.S`` (div by zero, overflow, W forms)
RVC                            ``rvc.S`` (every RV64C form), kernels (compiled with C)
AMO, LR/SC                     ``amo.S``
CSR access                     ``csr.S`` (read/write/set/clear, immediates, read-only trap)
Traps                          ``trap.S`` (ecall from M/S/U, ebreak, illegal, misaligned,
                               access fault, delegation to S, mret/sret)
Fence.i, self-modifying code   ``fencei.S``
Integer kernels                ``sort.c``, ``crc.c``, ``list.c``, ``matmul.c``
Performance                    ``perf_chain1.S``, ``perf_chains4.S``, ``perf_ldchain.S``,
                               ``perf_stream.S``, ``perf_mispred.S``
Random streams                 ``make test-random`` (seeds 1..4 on both configurations,
                               20 % AXI back-pressure)
Grouping on and off            every program under ``GROUPING=on`` and ``GROUPING=off`` in
                               ``make perf``; the suite runs with grouping on
=============================  ==============================================================

Performance targets
-------------------

``make perf`` runs at vision-host with the 100-cycle memory and prints each target beside the
figure measured by the core's counters, bracketed in the program by reads of ``mcycle`` and
``minstret`` (and ``mhpmcounter3``/``mhpmcounter4`` programmed to count pairs formed and
pairs refused). The program stores the figures in its ``wh_perf`` block, which the bench
prints. A missed target is printed as ``MISSED``.

* dependent add chain: IPC per chain at least 0.9 with grouping on, against 0.5 with it off
  (``perf_chain1.S`` one chain, ``perf_chains4.S`` four chains);
* L1-hit load-to-use: 3 cycles (``perf_ldchain.S``, pointer chasing in the L1, cycles per
  load minus the single-cycle add on the chain);
* streaming loads that miss the L1: at least 4 bytes per cycle (``perf_stream.S``);
* mispredict resolution to correct-path issue: at most 14 cycles (``perf_mispred.S``;
  estimated as the extra cycles of a loop with a random branch direction against the same
  loop with an alternating one, divided by half the branches, the expected number of
  mispredicts; a bound probe on the resolution and issue points would be exact);
* kernel suite geometric-mean IPC at least 1.5.

Cover points
------------

Covergroups sit in ``dv/coverage/`` and are sampled by the commit monitor; their results are
read with ``verilator_coverage`` from the coverage database.

* ``cg_retire``: instruction class crossed with privilege;
* ``cg_trap``: exception and interrupt causes, privilege, delegated to S or not;
* ``cg_pair``: pair candidates by the tail's kind (ALU, branch, store), from consecutive
  retirements where a single-cycle producer feeds the next instruction. Pairs actually
  formed and refused are counted by the core (``mhpmcounter3``/``4``) and printed per program
  by ``make perf``.

The covergroups sit in the class ``wh_coverage`` (sampled by the scoreboard); the bench is
built with ``--coverage-user`` and each run writes ``coverage.dat`` in its run folder.

Running
-------

``make test-model`` (model alone against Spike), ``make run ELF=<file> [CONFIG=...]
[GROUPING=...]``, ``make test-programs``, ``make test-random``, ``make perf``. ``DUT=stub``
builds the bench against the stand-in core instead of ``wh_core``. Each run leaves its
commit log, Spike's log, the bench output and ``coverage.dat`` in
``$(BUILD)/run/<config>-<grouping>/<program>/``.

Not run yet
-----------

* The core does not build yet (units missing from the file lists when this plan was
  written), so ``make run``, ``test-programs``, ``test-random`` and ``perf`` have run only
  against the stand-in core of ``dv/tb/stub/`` (``DUT=stub``), which steps its own copy of
  the model and drives AXI traffic that checks the slave agent. Those runs check the bench,
  not the design; they fail until the real core builds.
* Sv39 programs (S/U-mode paging, page faults, hardware A/D update): the model implements
  Sv39 but no suite program exercises it yet.
* AXI error ranges (``+axi_slverr``, ``+axi_decerr``) are access faults for the model as
  well, but no suite program runs with them yet.
* Interrupt programs: the agent can raise lines, but no suite program enables and takes an
  interrupt yet.
* Flush cover points (mispredict, trap, serialising instruction) and replay cover points.

* Debug mode (halt, resume, single-step): the core does not implement it; the debug agent
  only drives the request line.
* The corner cases of the requirements that need internal visibility (a failed load-hit
  speculation while the consumer is a pair's head, a page fault on a pair's tail after its
  head completed, an interrupt between a pair's head and tail, an ordering-violation flush
  during an A/D update, sfence.vma or fence.i racing walks and stale MOP pointers) have
  directed programs that create the situation, but no bound probe confirms that the
  situation occurred.
* Scheduler replay cover points wait for speculative wakeup in the core.
