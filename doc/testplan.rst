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
  With ``+reset_at=<cycle>`` it asserts both resets again once, at the first cycle from then
  on with an AXI transaction in flight, and the test reloads both memories from the ELF,
  resets the model, the interrupt sources and the AXI slave (which forgets what was in
  flight), restarts the scoreboard and its log, and the program runs again to completion; a
  run that ends before the reset fails (``reset.<config>`` checks of ``make test``, on
  ``crc``).

AXI4 slave agent (``wh_axi_slave``)
  Serves the core's 128-bit AXI4 master port from a sparse byte memory loaded from the ELF,
  as an adversary in every ``make test`` program run (``AXI_ADVERSARY`` in ``dv/dv.mk``; off
  in ``make perf``, which keeps the fixed 100-cycle memory). Read latency is counted in
  core-clock cycles from the AR handshake to the first R beat (default 100, ``+axi_latency=N``)
  and write responses from WLAST (default 20, ``+axi_wr_latency=N``), each plus a random 0..N
  cycles per transaction (``+axi_jitter=N``, 40 in program runs). Every ready and valid the
  agent drives is held low at random (``+axi_stall_pct=N``, 20 %). R beats of different IDs
  interleave (``+axi_interleave=1``: each beat comes from a random ready burst, the oldest of
  its ID);
  B responses of different IDs come in a random order; one ID keeps its order on both. A
  write takes effect in memory when its B response is sent. Address ranges can be given
  SLVERR or DECERR responses (``+axi_slverr=<lo>:<hi>``, ``+axi_decerr=<lo>:<hi>``, reads and
  writes, access faults for the model too) or SLVERR for writes only
  (``+axi_wr_slverr=<lo>:<hi>``: a write-back's error is imprecise, reported on the
  bus-error record; a device store, performed at the ROB head, takes a precise access
  fault, which the model does not expect for a write-only range). Memory checker: a read of a 64-byte line whose write burst was accepted but
  not yet answered with B fails the run (until B the write need not be visible, and here it
  is not, so such a refill would return old data); ``+axi_order_check=0`` turns it off for
  diagnosis. Protocol rules (stable payload while valid and not ready, WLAST on the last
  beat, burst type INCR or WRAP, size within the bus width) are checked by the agent and
  fail the run.

AXI4 protocol checker (``wh_tb_axi_chk``, ``dv/tb/``)
  Concurrent assertions at the core's master port, written from the AMBA AXI4
  specification ("Handshake process"), in every top-level run: on AR and AW, VALID stays high
  and every field (ID, address, length, size, burst, lock, cache, protection) stays stable
  from a cycle with VALID and not READY to the handshake; on W, VALID and WDATA, WSTRB, WLAST
  likewise; on R and B the bench slave's VALID and payload likewise; no master VALID or READY
  unknown outside reset. Off while the fabric's reset (the system reset, or the core's
  ``ndmreset_o``, which the integration guide wires to the fabric) is high and for 4 system
  cycles after it. A failed assertion stops the run (``bench crashed`` in its RESULT line).

Interrupt agent (``wh_irq_agent``) and interrupt sources (``wh_irq_device``)
  Drives the four interrupt levels a platform's ACLINT and PLIC drive (machine external,
  timer and software, supervisor external) and ``time_i``; STIP comes from software or Sstc
  and SSIP from software, so the core's supervisor timer and software inputs, while it still
  has them, are held low. ``time_i`` increments once every 10 core cycles.
  Programs ask for interrupts with stores, which the scoreboard hands to the agent once
  checked (a level changes two core cycles after the store's retirement is traced):

  * device registers at Spike's platform addresses, so Spike takes the same interrupts at
    the same instructions: CLINT ``msip`` (0x0200_0000, machine software), ``mtimecmp``
    (0x0200_4000, machine timer pending while time >= mtimecmp; all ones at reset, where
    Spike's is 0, so programs write it first), the UART interrupt enable (0x1000_0001 bit 1:
    PLIC source 1, pending while enabled), routed as Spike's PLIC routes it: to context 0
    (machine external) and context 1 (supervisor external) when the source's priority
    (0x0C00_0004) exceeds the context's threshold (0x0C20_0000, 0x0C20_1000) and the context
    enables it (0x0C00_2000, 0x0C00_2080); no claim or completion. Programs raise with
    ``mstatus.MIE`` clear, wait with ``wfi`` and take the interrupt right after the CSR write that sets MIE,
    and read a device register back before ``mret`` so the level is low;
  * the mailbox doubleword ``wh_irq_mailbox`` (an ELF symbol in main memory): a store of
    ``{delay[31:16], lines[11:0]}`` sets the lines to ``lines`` after ``delay`` cycles
    (retired instructions in the model-only run). Spike sees a plain store, so a handler
    driven this way is asynchronous: it lies between the symbols ``wh_async_begin`` and
    ``wh_async_end``, must leave every register and location the rest of the program uses
    unchanged, and its lines are left out of the Spike comparison (the model checks them on
    the core).

  A line can also be raised at a cycle given by ``+irq_<code>_at=<cycle>`` (``code`` is the
  mcause interrupt number: 3, 7, 9, 11) and held for 200 cycles.

Memory map (``wh_platform``) and platform devices (``wh_platform_mem``)
  Main memory 0x8000_0000..0xFFFF_FFFF; device windows: the boot ROM window
  0x0000_1000..0x0000_1FFF (the device tree blob at 0x1020 with ``+dtb``, where Spike's boot
  ROM has it), the HTIF window 0x0010_0000..0x0010_0FFF (plain memory, uncached on the core;
  a RAM region on Spike, ``SPIKE_MEM``), the CLINT 0x0200_0000..0x020B_FFFF, the PLIC
  0x0C00_0000..0x0CFF_FFFF and the console UART 0x1000_0000..0x1000_00FF; an error window
  0x0300_0000..0x0300_FFFF answered with SLVERR; every other address answered with DECERR.
  The model raises access faults at the same places, and on Spike the error window and the
  gaps are unmapped (access faults too). The bench and the model each have a platform
  memory (``wh_platform_mem``) that serves the devices whose reads are not plain memory:

  * the console UART (``wh_console_uart``), a 16550 as Spike presents it: LSR reads 0x60
    (transmitter empty), IIR 0xC1 or 0xC2 (THRI enabled), MSR 0xB0, IER, LCR, MCR, SCR and,
    under LCR.DLAB, DLL and DLM read back; a byte written to THR goes to the run's console
    log (``console.log`` in the run's directory, ``+console``; each line also printed with
    the prefix ``CONSOLE``) when the AXI slave performs the write;
  * the CLINT's mtime at 0x0200_BFF8: the bus side returns the platform time the interrupt
    agent drives on ``time_i`` when the read beat is sent and hands the value to the model
    side, whose read of the same retired load returns it (a device load is performed once,
    when oldest); writes have no effect. In the model-only run mtime is the model's time.
    Spike's mtime counts instructions, so the Spike comparison compares mtime loads by
    register number only;
  * HTIF (``wh_program``): a retired store to ``tohost`` of an exit request (device 0, bit 0
    set) ends the run; a console command (device 1, command 1) sends its byte to the console
    log; after every other non-zero command ``tohost`` reads 0 again, in the model's memory at
    once and on the bus after the core's write is performed, as Spike's host clears it (no
    reply in ``fromhost``, as Spike's host writes none for a console byte). A program that
    polls ``tohost`` keeps it in the HTIF window: a cached ``tohost`` would hold the command
    in the data cache.

Device tree (``dv/env/wh_bench.dts``)
  The bench platform as a device tree, compiled by dtc at build time (one blob per
  configuration, ``$(BUILD)/dtb/wh_bench-<config>.dtb``, with its number of PMP entries):
  one hart with the core's ISA string and Sv39, 2 GiB of memory, the CLINT, the PLIC (one
  source), the UART (the chosen console) and HTIF with tohost and fromhost in the HTIF
  window; timebase 40 MHz (the agent's time counts once every 10 cycles of 400 MHz). The
  same blob is given to Spike (``--dtb``), which then takes its PMP and MMU options from it.

Debug agent (``wh_debug_agent``, ``wh_jtag_driver``)
  A debugger on the core's JTAG pins (``wh_tb_jtag_if``), from the RISC-V External Debug
  Support 0.13.2 ("Debug Transport Module", "Debug Module Interface", "Debug Module").
  ``wh_jtag_driver`` drives tck (50 MHz by default), tms, tdi and trst_n and samples tdo at
  the rising edge: TAP reset (trst_n pulse, five tms-high clocks), IR and DR scans from and
  back to Run-Test/Idle. The agent reads IDCODE (bit 0 set) and dtmcs (version 1, abits,
  idle), runs DMI accesses as a start scan, ``idle`` Run-Test/Idle cycles and a nop scan that
  collects status and data; a busy status is cleared by dmireset (which lets the access in
  flight complete) and the collecting scan repeated with one more idle cycle, so no access is
  sent twice; a failed status is an error. On top: activation, halt and resume with
  the dmstatus all/any fields and resumeack, halt on reset (setresethaltreq, ndmreset),
  ackhavereset, Access Register commands (64-bit GPRs and CSRs, transfer, postexec, aarsize),
  abstractauto, program buffer execution with cmderr, System Bus Access (8 to 64 bits,
  autoincrement, readonaddr, readondata, sberror) and triggers by abstract CSR writes. Every
  poll has a bound; a missed bound is an error that fails the run. It also checks that
  ``halted_o`` rises within 8 cycles of every debug-mode entry the trace shows and falls
  within 8 cycles of a DRET's retirement. The scoreboard accepts a halt entry (trace cause
  19) only while a halt request of the agent is outstanding, and a halt on reset (21) only
  with its resethaltreq armed.

remote_bitbang agent (``wh_rbb_agent``, ``dv/tb/wh_jtag_rbb.c``)
  With ``+jtag_port=<n>`` the JTAG pins belong to a debugger on a TCP socket (127.0.0.1:n)
  speaking OpenOCD's remote_bitbang protocol (as OpenOCD's developer guide defines it:
  ``0``..``7`` pin writes, ``R`` tdo read, ``r``..``u`` trst/srst, ``B``/``b``, ``Q``; the
  optional sleep requests are accepted and ignored). The DPI-C server never blocks once the
  debugger is connected, so the core keeps running between requests; srst is not connected
  (the debugger resets through ndmreset). The run ends when the debugger quits; it passes
  when the scoreboard found no mismatch. Halt requests of an outside debugger are not known
  to the bench, so every halt entry is accepted then (their PC is still checked).

Debug tests (``wh_debug_seq`` and one class per test, ``wh_debug_tests``)
  ``+debug_test=<name>`` runs the sequence beside ``dv/tests/cases/debug_<name>.S``. The
  program reports its phase in ``s10`` and waits for ``s11`` (``debug_macros.h``); the
  sequence halts until the program is in the phase, works, writes ``s11`` by an abstract
  command and resumes. Expected values come from the specification, the ELF's labels, the
  bench's memory and the reference model (which follows the debug ROM's and the program
  buffer's retirements, so a register read through the debug module is compared with the
  model's register; the debug ROM's scratch register s0, which holds the ROM's values while
  the hart is halted, is checked against the program's value instead). Every debugger
  command runs the ROM's FENCE.I, which drops the MOP pointers: a test that needs a pair
  formed lets the program run or steps with resume requests alone. A check that fails, a
  sequence that does not finish before the program
  ends, or a bench-side cover point (``Debug...``, counted by the sequence when the event it
  names was observed) that the program requires and that stays 0 fails the run.

Commit monitor (``wh_commit_monitor``)
  Samples the commit trace every core cycle and produces one transaction per retired
  instruction, in slot order, and one trap transaction per trap. The group's store is
  attached to the slot named by ``trace_mem_slot_o``. It checks that valid slots are
  contiguous from slot 0, that ``trace_iretire_o`` equals their number and that the store's
  slot retired.

Reference model (``dv/model/``, package ``wh_model_pkg``)
  A transaction-level RV64IMAC + Zicsr + Zifencei model with M, S and U modes, traps,
  delegation, interrupts, Sv39 translation, the CSRs of the design (including
  ``CSR_MWHCTL``, 0x7C0) and the counters, and from the privileged specification:

  * PMP ("Physical Memory Protection"): 16 entries on vision-host, 8 on bringup-min
    (``+config``), grain 4 KiB, OFF/TOR/NAPOT (NA4 cannot be selected with this grain and is
    written as NAPOT; R = 0 with W = 1 is written with W clear, both as Spike), the lock bit
    (also locking the previous address of a TOR entry), ``pmpaddr`` read with the grain's low
    bits, checked on fetch, load, store, AMO (read and write), page-table reads and A/D
    writes (as S-mode, with the access fault of the original access); M-mode checked only
    against locked entries; no match fails S and U. Every entry resets to OFF, so a program
    that leaves M-mode opens the whole space with entry 0 first (``PMP_ALLOW_ALL`` in
    ``test_macros.h``, what firmware does);
  * ``menvcfg`` (FIOM, CBIE, CBCFE, CBZE, ADUE, PBMTE, STCE) and ``senvcfg`` (FIOM, CBIE,
    CBCFE, CBZE), WARL; A and D: with ``menvcfg.ADUE`` (Svadu) the walk writes them, without
    it (the reset value) an access that would change them takes a page fault (Svade);
    Svpbmt: a leaf's PBMT must be 0 unless ``menvcfg.PBMTE``, 3 is reserved, a pointer's
    must be 0; PTE bits 60:54 and N are reserved;
  * Sstc: ``stimecmp``; with ``menvcfg.STCE`` STIP is time >= stimecmp and not writable;
    below M ``stimecmp`` needs STCE and ``mcounteren.TM``; ``mconfigptr`` reads 0;
  * Sscofpmf: ``mhpmevent`` OF/MINH/SINH/UINH (mhpmevent3-10; the event number is stored
    when it is one of the register page's events, else 0; mhpmevent11-31 read 0),
    ``scountovf`` (below M masked by ``mcounteren``), LCOFI (cause 13, delegable); an LCOFI
    the core takes sets LCOFIP as the hardware does; ``scountovf`` reads take the core's
    value;
  * ``mbuserr`` (0x7C1) reads take the core's value, writing 0 clears the model's pending
    bus-error interrupt (local interrupt 24, M-level), which is set when the core takes it;
  * ``mip``: reads see the software bits OR the lines (MEIP, SEIP, MTIP, MSIP), and CSRRS /
    CSRRC modify only the software bits, SEIP included ("Machine Interrupt Registers").

  It is stepped once per retired instruction and is written from the RISC-V specifications and ``wh_pkg``, not from the RTL.
  Rules where the ISA leaves a choice follow Spike, so the model can be checked against
  Spike first:

  * misaligned loads, stores and AMOs trap (cause 4 or 6, tval = address);
  * ``mtval`` is the PC for ``ebreak``, the instruction bits for an illegal instruction, zero
    for ``ecall``;
  * ``medeleg`` writable bits are 1..9, 12, 13, 15; ``mideleg`` 1, 5, 9, 13; ``mie`` 1, 3, 5,
    7, 9, 11, 13 and 24;
  * ``mret``/``sret`` set the previous-privilege field to U;
  * a trap clears the LR reservation.

  Debug mode, from the RISC-V External Debug Support ("Debug Mode", "Single Step", "Core
  Debug Registers", "Trigger Module") and the fixed definitions of ``wh_cfg_pkg``:
  ``dcsr`` (reset 0x4000_0003, xdebugver 4, writable ebreakm/s/u, stepie, stopcount,
  stoptime, step, prv with 2 written as 0, cause read-only), ``dpc`` (bit 0 clear),
  ``dscratch0`` and ``dscratch1``, each an illegal instruction outside debug mode, and DRET
  illegal outside it. Entries: EBREAK with ``dcsr.ebreakm/s/u`` set for the current
  privilege (cause 1, ``dpc`` = the EBREAK, no ``mepc``/``mcause`` change); a trigger with
  action 1 (cause 2); the end of a single step (cause 4): after a DRET with ``dcsr.step`` one
  instruction retires or one trap is taken, and the entry comes before the next instruction
  (the handler's first after a trap), no interrupt being taken meanwhile with
  ``dcsr.stepie`` clear; a halt request (cause 3), asynchronous like an interrupt: the model
  takes it where the trace shows it (cause 19), also at the end of a step; a halt on reset
  (cause 5) before the first instruction. Entry sets ``dpc``, ``dcsr.cause`` and ``dcsr.prv``
  and M-mode, and continues at DebugBase + DebugHaltOffset (0x800), the debug module's ROM.
  It is returned as a trap record with ``interrupt`` set and cause 16 + ``dcsr.cause``,
  ``tval`` 0, as the trace shows it. The debug module's region (DebugBase, 4 KiB: ROM,
  abstract-command program, program buffer, data registers) is not in the model's memory:
  the scoreboard hands the model each record's instruction word and loaded value, which the
  model uses for a fetch or a load in that region (as the trace shows them; everything the
  instructions do with them is checked); a trap there, whose instruction the trace does not
  show, is followed to the exception entry without any CSR change. In debug mode no
  interrupt or halt is accepted, no trigger matches, WFI has no effect, ``mstatus.MPRV`` does
  not apply, an EBREAK goes to the halt entry and any other exception to DebugBase +
  DebugExceptionOffset (0x808) without changing a CSR, and with ``dcsr.stopcount`` the
  model's own counters stop (on the core counters are read loosely). DRET resumes at ``dpc``
  in ``dcsr.prv``, clearing MPRV below M.

  Store-conditional: the model's reservation is set by LR and cleared by SC and every trap.
  With the core, the scoreboard also hands the model each record's destination value; an SC
  that the core failed while the model's reservation holds is a spurious failure (the
  unprivileged specification allows one; the core's reservation is lost when the line is
  evicted), which the model follows and counts (``SC-SPURIOUS`` at the end of the run); more
  than 16 in a row fail the run, for forward progress. An SC that the core completes while
  the model has no reservation is a mismatch.

  Triggers (``wh_rv_triggers``, Sdtrig as version 1.0 of the specification defines it, the
  version that has mcontrol6): ``tselect``, ``tdata1``, ``tdata2``, ``tdata3`` (0) and
  ``tinfo``: version 1 and one bit per type the selected trigger can take ("Trigger Info":
  0x0100_0040 for an mcontrol6 trigger, which never reads another type, as a write of type
  0 or 15 leaves it mcontrol6 with nothing enabled; 0x0100_8008 for the icount trigger,
  which reads type 15 when free); TriggerCount mcontrol6 triggers on execute, load and store:
  select 0 compares the virtual address of the access's first byte (or the pc), select 1 the
  data ("select": the value loaded, of the access's size, zero-extended; the store's rs2 cut
  to its size; execute is written as 0 with select 1); match equal, NAPOT, >=, <, mask low and
  mask high, other values written as 0; size 0 or 1, 2, 3, 5 (8, 16, 32 and 64-bit accesses,
  2 and 3 also 16 and 32-bit instructions), 4, 6 and 7 written as 0; with select 1 and match
  0 to 3 only the low N bits of the value and of ``tdata2`` are compared for an N-bit access
  ("match": the specification's rule; with size 0 it defines the result for 64-bit accesses
  only), match 4 and 5 take the 32-bit halves of the zero-extended value and of ``tdata2``;
  m/s/u, chain (every trigger of a chain matches the same access, each on its own compare
  value), action 0 breakpoint exception with ``tval`` = the address, action 1 debug-mode
  entry, the triggering instruction does not retire; and one icount trigger at index
  TriggerCount (count, m/s/u, pending, action). Execute matches are checked before the
  fetch (a trigger with a size after it, when the length is known), load and store address
  matches and store data matches before the address checks, load data matches after the
  access and its faults, as the specification's "Synchronous exception priority" orders
  them; LR is a load, SC a store, an AMO matches by address as either and never by data (the
  specification leaves AMO data unspecified); an action-0 trigger matches in M-mode only with
  ``mstatus.MIE`` set; action 1 and dmode need debug mode to be written; no trigger matches
  a cache-block operation (unspecified in the CMO specification).

  Cache-block operations ("Cache Management Operation" extensions, 64-byte blocks):
  ``cbo.inval``, ``cbo.clean``, ``cbo.flush`` (Zicbom) and ``cbo.zero`` (Zicboz), rd = 0;
  below M-mode each needs its ``menvcfg`` enable (CBIE not 00, CBCFE, CBZE), in U-mode the
  ``senvcfg`` one too, else an illegal instruction (``tval`` the encoding); CBIE 01 makes
  ``cbo.inval`` a flush. Management operations are permitted where a load or a store is
  (the accessed bit is checked, the dirty bit is not) and otherwise raise a store page fault
  where translation permits no access and a store access fault otherwise; ``cbo.zero`` is a
  store of zeros to the aligned block (store permission, A and D); ``tval`` = rs1; no
  misaligned exception. The model's memory is the point of coherence; after an invalidate
  operation (M-mode, or CBIE 11) of a block not cleaned or flushed since the hart's last
  store to it, loads from the block take the core's value (the specification's load-value
  rule lets them return the older data in memory) until a ``cbo.zero`` of it. The Zicbop
  prefetch hints are ORI with rd = x0, no-ops in the base ISA. A CBO retires with no memory
  record (the trace's store fields carry at most 8 bytes; Spike logs ``cbo.zero`` as 64
  byte stores, which the log comparison does not compare against a record without writes).

  These WARL choices are the model's reading of the specification and are compared with the
  design's documented ones when both are present (see "Not run yet").

  Counter reads (``cycle``, ``time``, ``instret``, ``mcycle``, ``minstret``,
  ``hpmcounterN``, ``mhpmcounterN``) and the implementation identifiers (``mvendorid``,
  ``marchid``, ``mimpid``) are compared loosely: the model takes the value the core
  produced and writes it into its own register. In the model-only mode it returns the
  retired-instruction count for every cycle and instret counter, as Spike does (starting at
  5 at the ELF entry, the length of Spike's boot ROM), and for ``time`` the platform time
  (steps taken plus steps spent in WFI). A program whose page tables leave A or D clear and
  that relies on the hardware update sets ``menvcfg.ADUE`` itself, on every platform
  (``ENABLE_ADUE`` in ``dv/tests/common/sv39.h``).

  The trace's store data is compared up to the access size (bytes above it carry no
  meaning). A CSR instruction sees the interrupt levels the core's CSR file had at its read:
  the agent monitors the lines after the CSR file's synchronizer and the file's read strobe
  (``wh_tb_irq_if``), keeps the cycle and levels of the last 16 reads, and the scoreboard
  gives the model those of the last read at or before the instruction's retirement (two
  cycles before the monitor cycle that checks it: the trace shows a retirement two cycles
  later, and a younger CSR instruction reads at least two cycles after an older one retires).
  A program may poll a line while it changes, and every read is checked
  (``irq_poll.S``).

Scoreboard (``wh_scoreboard``)
  For each monitor transaction it steps the model and compares PC, instruction bits,
  destination register and value, the store (address, data, size) and, for traps, the cause
  and the trapping PC. Interrupts are taken by the model when and where the core reports
  taking one, after the checks of ``wh_irq_checker`` (below: pending, enabled, first in
  priority, taken within a bound). The first
  mismatch ends the run with a failure. The run ends when the model retires a store to the
  physical address of ``tohost``, whatever virtual address the program used; the device
  registers are matched by physical address too.

Watchdog (``wh_watchdog``)
  Fails the run when nothing retires for ``+hang_cycles=N`` core cycles (default 20000) or
  when the run exceeds ``+max_cycles=N``. The scoreboard fails a trap loop (the same trap at
  the same PC 8 times in a row).

Random instruction streams (``wh_rand_program``)
  Writes a program into the bench memory with ``$urandom`` (fixed seed from ``+seed=N``):
  ALU, shift, W, M operations with dependence chains that form pairs, forward bounded
  branches, jumps, loads and stores of every size in a small aliased region, CSR accesses to
  ``mscratch``/``sscratch``/``mepc``, ecall/ebreak/illegal/misaligned traps served by a
  handler that skips the trapping instruction, and RVC instructions (arithmetic, moves,
  shifts, immediates, forward ``c.beqz``/``c.bnez``/``c.j``; no compressed loads or stores),
  after which 32-bit instructions sit at 2-byte boundaries. Checked by the model only.
  Memory draws are 12 of every 24 (loads, stores and AMOs; misaligned ones trap and are
  skipped), so that a quarter or more of the retirements reach the memory system.
  Every draw of the generators goes through a function (``wh_rand_program::roll`` and
  ``rnd32``): Verilator 5.052 evaluates equal expressions over ``$urandom`` in one block
  once (a loop it unrolls included), so that two ``$urandom % 2`` in a block, or one in a
  short loop, gave the same value each time.

Random privileged programs (``wh_rand_priv_program``, ``+random_priv=1``)
  One class per part: ``wh_rand_page_table`` builds the Sv39 tables (4 KiB pages, two 2 MiB
  code pages, S (RWX) and U (RX), a writable 2 MiB alias of the S code, two 1 GiB data pages in the
  lower and upper halves of the address space, one with U set and one without, and eight
  4 KiB data windows on random pool pages, so that they alias, with random permissions: R,
  RW, RWX, X only, W only (reserved), U or not, A or D clear now and then);
  ``wh_rand_trap_gen`` writes the M- and S-mode handlers; ``wh_rand_priv_body`` writes the
  S- and U-mode segments; ``wh_irq_scheduler`` raises the platform lines. The M-mode setup
  draws per seed: ``medeleg`` (a nonempty subset of instruction-address misaligned,
  illegal instruction, breakpoint, load and store misaligned, ECALL from U and the three
  page faults), ``mideleg`` (nonempty, of SSI, SEI and, with Sstc, STI), ``menvcfg.STCE`` and
  ``menvcfg.ADUE``, ``scounteren``, the ASID, direct or vectored ``mtvec`` and ``stvec``
  (vectored: a table of 32 jumps to the handler, interrupts entering at BASE + 4 x cause) and
  the permissions of one PMP region; it sets four PMP entries (pool page 3 read-only, NAPOT;
  pool page 2 with no access, RW or RX, TOR; all memory RWX, NAPOT, last in priority),
  ``mie`` with all six standard interrupts, and ``mhpmevent3`` = pairs formed with MINH, a
  counter of the pairs formed in S and U. With ``mstatus.MPRV`` set and MPP = S, then U, it
  makes six loads, stores and AMOs at a data base of that mode (translated and checked as S
  and U), in the setup and again in the exit code. 16 segments (8 S, 8 U) of 150 draws each end in ECALL; a
  table of 48 visits in random order (each with its mode, now and then the other one, whose
  fetch faults; SIE, SUM and MXR; SSIP or, without Sstc, STIP to raise) drives the handlers,
  which enter each visit with MRET or SRET. Handlers: an ECALL or an instruction fetch fault
  switches to the next visit, any other exception returns past the (32-bit) trapping
  instruction, an interrupt clears its source (``mip``/``sip`` software bit, ``stimecmp``
  set to all ones, a store of the cause's bit to the scheduler's acknowledge doubleword).
  The S handler runs in S and is preempted by M-level interrupts; each handler has its own
  registers. A segment's data base is, seven times in eight, on pool page 0 or 1 through the
  1 GiB page whose U bit fits its mode (accessible), else any data address (windows
  included). Segments draw the stream of ``wh_rand_program`` on x1..x23 plus counted loops
  of dependent ALU operations (8 to 39 times: MOP pointers train, pairs form), counted loops
  of loads of every size, stores, AMOs and a few ALU operations at an accessible data base
  (4 to 15 times), LR/SC pairs,
  an address computed just before its load or store (a pair whose tail may fault), and, in
  S, ``sstatus.SIE`` set and cleared, ``sip.SSIP``, ``stimecmp`` a few ticks ahead (with
  Sstc), SFENCE.VMA in its four forms followed by a load and a second SFENCE.VMA (which may
  race the load's walk), page tables changed at run time (a data window's leaf entry
  rewritten with another pool page, permissions, U, A or D through the tables' address in
  the 1 GiB page S may access, then SFENCE.VMA of all addresses or of the window's page, and
  a load through the window), WFI, and code written at run time (a store of an instruction word
  through the writable alias or at its own address, FENCE.I, then the patched word, which
  held another instruction before, and a consumer of its result, so that a pair formed on an
  earlier visit is stale); in U and S, EBREAK, illegal words, MRET in S and SRET in
  U (illegal), counter reads (``mcounteren``/``scounteren``) and ``sscratch``/``mscratch``.
  The program ends with a store to ``tohost`` in M-mode, with fail code 2 when the pair
  counter read 0 (grouping on). Cover points (``wh_rand_priv_cover``, ``COVER-PRIV`` lines of
  ``bench.log``), each required at least once per run: instructions retired in S and in U,
  exceptions and interrupts taken in S (delegated), interrupts taken per cause (SSI, MSI,
  STI, MTI, SEI, MEI), fetches from the 2 MiB pages, data accesses through the 1 GiB pages,
  page faults, FENCE.I in S, store-conditionals below M.

Memory mix of the random streams
  Every run prints ``MIX retired=N loads=L stores=S amo=A memory=P%`` (the checked
  retirements: loads, stores and the A extension's LR, SC and AMO, compressed forms
  included); a generated stream (``random``, ``random-mem``, ``random-su``) fails below 25 %.

Interrupt scheduler (``wh_irq_scheduler``)
  In the interrupt sources of the agent: every 100 to 1,500 core cycles (its own xorshift
  generator, seeded with the stream's seed) it raises one of MSI, MTI, SEI and MEI, or in one
  raise of four also two to four of them at once, and holds each until the program stores
  its mip bit to the acknowledge doubleword (a retired store, by physical address).

Interrupt checks (``wh_irq_checker``, every top-level run)
  From the reference model's pending and enable state and the priority order of the
  privileged specification ("Machine Interrupt Registers": MEI, MSI, MTI, SEI, SSI, STI, then
  LCOFI; interrupts for M before those for S). The agent keeps the last 64 cycles of the
  lines and time it drove. A platform line (or STIP from Sstc's time >= stimecmp) counts as
  possibly pending when it was high at some cycle of the last W = 16 cycles (the latest
  time), surely pending when it was high through all of them (the time of 16 cycles ago);
  software bits are the model's, in program order. An interrupt the core takes (standard
  causes) must be possibly pending and enabled at that instruction, with no surely pending,
  enabled interrupt before it in the priority order. While an interrupt is surely pending
  and enabled, at most B = 32 instructions may retire before the core takes an interrupt
  (pending and enabled as the model's choice of the interrupt to take sees them; check 1's
  enable is the model's other enable function, so a fault in either shows).
  W and B from the design: a line passes a two-flop synchronizer (2 core cycles), the CSR
  file's choice of the interrupt is registered (1), the bench drives a level one cycle after
  it computes it (1) and the commit monitor sees a trap in the cycle the trace shows it (1):
  6 cycles from the agent's level to the trap; the time crossing takes 4 to 5 core cycles
  plus a registered compare, 9 in all. W = 16 leaves margin over both. Once an interrupt is
  surely pending the core has seen it for several cycles (or, for a software bit or an
  enable written by a CSR instruction, the write has committed, and the registered choice
  follows one cycle later), so it is taken at the next commit; meanwhile up to four
  instructions retire a cycle (commit width 4 at vision-host, 2 at bringup-min). B = 32 is
  eight cycles of four retirements. Each run prints ``IRQ-CHECK taken N longest wait M
  retirements (bound 32)`` in ``bench.log``: the longest wait over the ``random-su`` runs
  was 13 retirements (``make random-su.<config>.<seed>``, seeds 31 to 36 on both
  configurations) with the earlier, ALU-heavy streams; with the memory-heavy streams it is
  9 to 12 at bringup-min, and every vision-host seed exceeds the bound in a loop of loads,
  stores and AMOs (a known issue: the core defers an interrupt while slot 0 is a load or
  store and retires the run behind it).

Test class (``wh_test``)
  Reads the plusargs, builds and connects the agents, loads the ELF or generates a random
  program, runs to the end and prints the ``RESULT`` line. A program names the cover points
  it exists to hit (``REQUIRE_COVER(<point>)``, symbols ``wh_cover_<point>``): the run fails
  when one stayed at 0 (points about pairs and MOP pointers only in runs with grouping on),
  and a corner program (``corner_*``) that names none fails too.

Boot and program loading
------------------------

Programs are ELF files linked with ``dv/tests/common/link.ld`` at 0x8000_0000. A short C file
(``dv/tb/wh_elf_loader.c``, DPI-C) reads the ELF's loadable segments, its entry and the
``tohost`` and ``wh_perf`` symbols. The boot stub (``dv/tests/common/boot.S``) is linked at
0x8FFF_F000, inside main memory and above every program; ``boot_addr_i`` points at it. It
leaves the registers exactly as Spike's boot ROM leaves them at the ELF entry (``a0`` = hart
ID 0, ``a1`` = 0x1020, ``t0`` = entry, every other register zero; it zeroes x1..x31 first, as
the registers have no defined value after reset), sets ``CSR_MWHCTL`` bit 0 when the run has
grouping off, and jumps to the entry. The bench patches two doublewords of
the stub (``boot_entry`` and ``boot_flags``) before reset.

A run ends when a store of an HTIF exit request to ``tohost`` retires: value 1 passes, any
other odd value ``(code << 1) | 1`` fails with that code; HTIF console commands are served
and the run goes on (see the platform devices above). With ``+dtb=<blob>`` the blob is
loaded at 0x1020, where the stub's ``a1`` points.

Spike cross-check
-----------------

Every suite program is run on Spike (``--isa=rv64imac_zicsr_zifencei_zicntr_zihpm_zicbom_
zicboz_zicbop_sstc_sscofpmf_svpbmt_svadu --priv=msu --pmpregions=16`` (8 on bringup-min)
``--pmpgranularity=4096 --log-commits``). The bench writes its own commit log in Spike's
format.
``dv/scripts/spike_compare.py`` compares the two logs from the ELF entry (Spike's boot ROM
lines and the stub's lines are skipped) up to and including the store to ``tohost``: PC,
instruction bits, destination register write, and memory writes (a store in one log and not
in the other is a mismatch; a CBO.ZERO matches when Spike's 64 logged byte writes are zeros
within its block, which the bench's record does not list: later loads check the line). Counter reads are compared by register number only, and so is
every value derived from one: the script marks a register or memory byte written from a
counter value while the two logs hold different values there (a write of equal values
unmarks it) and treats an instruction that reads a marked register or loads a marked byte
the same way; a store of such a value is compared by address only. Source registers are
decoded per opcode (R, I, S, B forms, AMO, LR, the CSR register forms, SFENCE.VMA, CBO; the
compressed forms by their expansion, so ``x2`` is a source of the stack-pointer forms only),
never from every register field. A missing
Spike binary fails the run, and ``RESULT pass`` requires the comparison to have run and
matched for every program built with gcc (debug-mode programs up to their first debug-mode
entry, see below); a run without it says so and fails. Only the generated random streams
are checked by the model alone (``NO-SPIKE`` in their ``RESULT`` line).

Where Spike computes a value otherwise than the specification the model follows, the
program marks the instruction with a symbol ``wh_spike_loose*`` and says why beside it: its
value is compared with Spike by register number only (``--loose-pc``), no branch depends on
it, and the model checks it on the core. One such place: Spike copies the supervisor
external line into the software SEIP bit on CSRRS/CSRRC of ``mip`` (``seip_sticky.S``).

``make test-model`` runs every suite program on the model alone (``dv/tb/tb_model.sv``) and
compares its log with Spike's; this is how the model was checked before the bench trusted
it. Random programs are checked by the model only.

Debug tests (``dv/tests/cases/debug_*.S``, ``debug.<config>.<program>`` checks of ``make
test``, ``make test-debug``) are linked like every program and run on the core only, beside
their debugger sequence (the model alone has no debug module). Spike cannot halt: it runs
400,000 instructions (its interactive ``rs``, as the program waits for the debugger forever
there) and its log is compared with the bench's up to the bench's first instruction in the
debug module's region (``spike_compare.py --until``); the model checks the rest.
``openocd.<config>`` runs OpenOCD 0.12 against the bench (see the table).

Loads of the CLINT's mtime (0x0200_BFF8) are compared by register number only, like counter
reads: the bench's platform time is not Spike's instruction count. A program can have
several asynchronous sections (symbol pairs ``wh_async_begin<suffix>``,
``wh_async_end<suffix>``). A program that switches between processes in an asynchronous
section stores the number of the context it resumes to ``wh_ctx_id``: its lines are then
compared per context (``--ctx``), in order within each, since where a process is preempted
depends on time and what each process executes does not (``os_kernel.S``).

Firmware that probes the hart (OpenSBI) takes other paths where a value legally differs from
Spike's: ``--warl`` accepts a divergence only after a branch or jump (JAL, JALR, a
conditional branch, C.J, C.JR, C.JALR, C.BEQZ, C.BNEZ; never C.MV or C.ADD), common to both
logs, that read a marked value (the reasons listed are those of the values it read, decided
before its own destination is written) (a counter, mtime, or a CSR of the list ``WARL_CSRS`` in the script,
each with its reason: hpm counters and event selectors writable on the core and hardwired on
Spike, medeleg and mideleg masks, mseccfg and the
trigger registers that Spike has and the core does not), or a trap on one side only of an
access to such a CSR. The logs are resynchronized at the nearest point where both run the
same 16 PCs; the registers the two paths leave different and every byte either side wrote
on the way are marked, every unmarked register must then hold the same value in both logs
(else the comparison fails at the resynchronization), and a store through a marked pointer
is compared by count only (the firmware's heap can differ). The result line
gives the number of divergences and of causes; ``compare.txt`` of the run lists each cause
with its count and each divergence. Any other difference fails as before.

Debug-mode programs (``dv/tests/cases/debug_*.S``, linked with
``dv/tests/common/debug_link.ld``, which places their debug program at 0x8FFF_E000, below
the boot stub page) need halt requests: on the model alone ``+debug_req_at`` counts model
steps (``DEBUG_REQ_STEPS`` in ``dv/dv.mk``, 300 and 1000), on the core cycles
(``DEBUG_REQ_CYCLES``, 4000 and 16000). Spike cannot halt and its debug ROM is not at the
design's address, so in ``make test-model`` Spike's log is compared only up to the first
debug-mode entry (``spike_compare.py --until``) and the rest of the run is checked by the
program's own checks on the model; on the core (``debug.<config>.<program>`` checks of
``make test``, ``make test-debug``) the core's log is compared with Spike's the same way, up
to the first debug-mode entry, and the model checks the rest.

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
Register header                ``prog.<config>.csr_header``: ``csr_header.c``, compiled
                               against ``sw/include/wh_csr.h``, reads every CSR address the
                               header defines with the header's value as the instruction's
                               immediate (an address the core lacks traps and fails the run);
                               writes each header field where this document's register page
                               makes it writable (mstatus fields and MPP values, mie, mip,
                               mideleg, sie, sip, tvec modes, satp mode, ASID and PPN masks,
                               menvcfg and senvcfg fields with CBIE 1 and 3, counter enables,
                               mcountinhibit, PMP R/W/X/TOR/NAPOT/L and the 4 KiB grain) and
                               checks the read-back; dcsr, dpc, dscratch0/1 must trap with the
                               header's address in mtval's instruction, and loads at the debug
                               region's base, halt and exception addresses and last
                               doubleword must take load access faults. After
                               ``wh_spike_until_begin`` (the model alone): every event number
                               written to mhpmevent3 reads back, WH_EV_COUNT stores 0,
                               mhpmevent3-10 with the privilege filters and OF, the selector
                               and counter after the last one read 0, OF in scountovf, the
                               counter values through both aliases, mstatus and mie written
                               with ones (only the header's fields read back), FIOM, mwhctl
                               GROUPING_OFF (also through the driver's ``wh_perf_grouping``),
                               mbuserr's reset record, the bus-error enable 24
                               and the trigger addresses. Not checked: the dcsr fields (debug
                               mode only) and mbuserr records (need an injected bus error)
CSR access in flight           ``csr_nodrain.S`` (minstret/instret/mcycle semantics with older
                               and younger work in flight, a minstret write, reads of older
                               writes, interrupts at CSR accesses, CSR accesses on both paths
                               of unpredictable branches)
Traps                          ``trap.S`` (ecall from M/S/U, ebreak, illegal, misaligned,
                               access fault, delegation to S, mret/sret)
Fence.i, self-modifying code   ``fencei.S``, ``corner_sfence_fencei.S``
Sv39, S-mode kernel, U-mode    ``vm.S`` (kernel megapage, 4 KiB user pages, read-only alias
                               megapage, misaligned megapage, U page faults and system
                               calls delegated to S, hardware A/D update, SUM, fetch fault
                               from S, sfence.vma by address after a PTE change)
Monitor, kernel, processes     ``os_kernel.S``: an M-mode monitor (mtime checked against
                               the time CSR, PMP entry 0 fencing the monitor off from S and
                               U, delegation, menvcfg.STCE, mcounteren.TM, console and
                               shutdown calls, verdict through the HTIF console) boots an
                               S-mode kernel: Sv39 with a 1 GiB identity page and a 2 MiB
                               alias of the page pool (pages zeroed through it), processes
                               A and B at the same virtual addresses under ASIDs 1 and 2,
                               demand paging from instruction, load and store page faults,
                               exit and remap system calls, sfence.vma by address and ASID
                               and by ASID, preemption by the Sstc timer with satp switched
                               without sfence.vma, access faults of S-mode loads and stores
                               to the monitor's memory; the kernel checks the results
                               (expected values computed independently of the design) and
                               every cover count kept in memory. Compared with Spike per
                               context (``--ctx``): the timer path, the switch and the HTIF
                               wait are asynchronous sections, the preemption counts loose
OpenSBI boot                   ``opensbi.<config>`` (not in ``make test``, see below):
                               Debian's OpenSBI 1.6 fw_jump (generic platform) with the
                               bench's device tree, started by a first-stage loader that
                               copies the blob from the boot ROM window into memory, boots
                               the payload ``sbi/sbi_payload.S``: SBI base and probes,
                               legacy console putchar, debug console write and write_byte,
                               sbi_set_timer with the supervisor timer interrupt taken
                               from WFI, Sv39 with a gigapage and a 4 KiB page and satp set,
                               system reset through HTIF. Every retirement is checked by
                               the model; the commit log is compared with Spike's run of
                               the same image and device tree with ``--warl`` (below); the
                               check passes only when ``WH-SBI-PAYLOAD: PASS`` is in the
                               console log. ``make opensbi-model`` runs the model alone
Delegation, sret               ``deleg.S`` (medeleg/mideleg masks, S/U exceptions, STIP and
                               SEIP set by M, SSIP by S, masked in S and taken in U,
                               vectored stvec)
Machine interrupts, wfi        ``irq.S`` (software, timer, external from the device
                               registers; priority; vectored mtvec; pending at mret to U)
AXI errors                     ``axierr.S`` (SLVERR window and DECERR gaps: load, store, AMO,
                               fetch access faults; misaligned first)
Memory map                     ``hirom_exec.S`` (code run from the bench's second executable
                               region, a device region above 4 GiB: loop, compressed
                               instructions across fetch blocks, a load from the region; a
                               fetch and a load just past it fault); ``dbgregion_fault.S``
                               (outside debug mode, M-mode loads, stores, an AMO and
                               fetches at 0x100, 0x388 and 0x800 take access faults with
                               mtval the address, as on Spike); ``mtvec_reset.S`` (a load
                               access fault before mtvec is written goes to the reset
                               address; model only after the fault, Spike bounded)
Ordering violations            ``ordv_shapes.S`` (a store whose address comes late through a
                               divide, a load to an L1 line right after it: same doubleword,
                               same byte, load wider than the store, store wider than the
                               load, other sizes, accesses inside a doubleword; the value
                               merged from store and memory; at most one violation each,
                               none for disjoint bytes or another doubleword; a load that
                               forwarded from an older store than its producer; cover
                               ``CovOrderViolation`` at least 10); ``lsu_stale_stack.S``
                               (an older store to a stack word that misses, commits and
                               waits in the store queue while a call, more than one ROB
                               size of instructions (both configurations) and a return
                               retire, then a younger store to the word with its address,
                               its data, both or neither late, and a load of the word: the
                               younger store's value)
Store sets                     ``ordv_storeset.S`` (a violation, then 16 runs of the same
                               store and load held by their store set with no violation;
                               an independent pair never held; cover ``CovOrderViolation``,
                               ``CovStoreSetWait`` at least 16); the clear in the unit bench
                               ``dv/unit/lsu/tb_lsu_ssp.sv`` (``make test-lsu-ssp``, both
                               configurations: SSIT and LFST against an independent model,
                               training, merging, aliasing, dropped requests, kills, the
                               clear's period and length, random groups); the 2^20-cycle
                               clear of the core is not run at the top level (too long)
Store drain                    ``store_drain.S`` (store misses interleaved with hits and
                               loads of the same and neighbouring doublewords, two stores
                               into each missing line, 24 lines of one set with write-backs
                               while later misses are in flight: data);
                               ``store_drain_miss.S`` (a store miss then eight hitting
                               stores, and the miss among them: at most 24 cycles of
                               ``EV_STORE_DRAIN_STALL``)
Refill bus errors              ``buserr_refill.S`` (program-declared SLVERR and DECERR pages
                               of main memory: load access faults of every size with mtval,
                               two loads on one failing line, AMO and LR, the failed line not
                               installed, a page walk through a table in the SLVERR page for
                               a load and a store in S-mode; cover ``CovBusError`` at least 8)
Imprecise bus errors           ``buserr_imprecise.S`` (program-declared read-error and
                               write-error pages: a committed store whose refill fails and a
                               write-back by FENCE.I that fails, each interrupt 24 with the
                               mbuserr record's kind and address; the first of two errors
                               only, nothing recorded while valid; cover ``CovBusErrorIrq``
                               at least 2, ``CovBusError`` at least 4)
AXI protocol faults, fetch     ``axi_rlast_ifetch.S`` (program-declared lines whose read
                               bursts get RLAST on beat 0, 1 or 2 and no further beat: a
                               JALR to each, then a fall-through into each through the
                               next-line prefetch, each an instruction access fault with
                               mtval the fetch address and the protocol-error record; cover
                               ``CovBusError`` at least 6); ``axi_rlast_ifetch_stale.S`` (the
                               same with the bursts' remaining beats after the early RLAST)
AXI protocol faults, data      ``axi_rlast_late_loads.S`` (a page whose read bursts miss RLAST
                               on the last beat and get an extra beat; 8 rounds of 8 good
                               line loads and one of the page back to back: the good data,
                               one load access fault a round; cover ``CovBusError`` at least
                               8); ``axi_rlast_tail_loads.S`` (the same with RLAST on beat 0
                               and the remaining beats after it); ``axi_bdup_writes.S``
                               (device stores answered with a second B while write-backs of
                               16 lines of one set run: every line and register read back,
                               no fault). The bench's slave fails a run in which an AR or AW
                               comes for an ID with beats or a B still to come
Random loads and stores        ``random-mem.<config>.<seed>`` (seeds 21..24, both
                               configurations): the random stream with load/store bursts
                               to 16 overlapping bytes in 30 % of its draws
                               (``dv/env/wh_rand_mem_seq.sv``: mixed sizes, late store
                               addresses through a divide, forwarding, partial overlaps);
                               fails when the core counted no ordering violation
Misaligned traps               ``misalign.S`` (every size and offset, AMO, LR/SC, M and U)
CSR privilege                  ``csrpriv.S`` (M CSRs from S, S from U, read-only, debug-only,
                               counters and counter enables, TVM, TSR, TW, xRET from below)
Privileged state (unit bench)  ``dv/unit/rob/tb_rob_csr.svh`` in ``make test-rob`` (both
                               configurations): SEIP read as line OR software bit with
                               CSRRS/CSRRC on the software bit, read-only machine bits,
                               synchronized lines, sip/sie delegation; menvcfg/senvcfg WARL,
                               mconfigptr, stimecmp legality (STCE, TM) and STIP from time,
                               Sstc timer taken in U to S; counter enables of cycle, time,
                               instret, hpm3/10/31 in S and U; PMP WARL, grain, lock, TOR
                               lock of the preceding pmpaddr, odd pmpcfg illegal;
                               mcountinhibit; mode filters against the bench's retirements
                               per privilege, OF, LCOFIP, scountovf, LCOFI in M and delegated
                               to S; mbuserr record, interrupt 24 vectored from U, priority
                               of all eight interrupts; platform time crossing monotonic with
                               a bounded lag
Triggers (unit bench)          ``dv/unit/rob/tb_rob_trig.svh`` in ``make test-rob`` (both
                               configurations): trigger enumeration and WARL fields, execute
                               triggers (equal, NAPOT, chained >= / <, pair tail, slot 1,
                               uncompleted load, MIE clear), load/store configuration to the
                               LSU and completions with EXC_BREAKPOINT and
                               EXC_TRIGGER_DEBUG, dmode, no firing in debug mode, action 1,
                               icount with both actions, dscratch1, stoptime, halt on reset
                               (cause 5, a request held through reset)
Corner cases                   ``corner_ldspec_pair.S``, ``corner_pf_tail.S``,
                               ``corner_irq_pair.S``, ``corner_ordv_walk.S``,
                               ``corner_sfence_fencei.S`` (see Cover points)
Integer kernels                ``sort.c``, ``crc.c``, ``list.c``, ``matmul.c`` and a second
                               version of each: ``sort2.c`` (heapsort, bottom-up merge
                               sort), ``crc2.c`` (bitwise with a branch per bit, slicing by
                               4), ``list2.c`` (index-linked 8-byte nodes, unlinking walk),
                               ``matmul2.c`` (8x8 tiles)
Performance                    ``perf_chain1.S``, ``perf_chains4.S``, ``perf_ldchain.S``,
                               ``perf_stream.S``, ``perf_mispred.S``
Halt and resume                ``debug_halt.S`` (dmstatus all/any halted, running, resumeack,
                               havereset after ackhavereset, unavail; haltsum0; dcsr.cause 3
                               and dpc against the model, four rounds; a halt request while
                               halted; dmactive 0 then 1 while halted: allhalted again, the
                               commands and the resume work)
Halt on reset                  ``debug_reset.S`` (setresethaltreq, ndmreset: halt before the
                               first instruction, dcsr.cause 5, dpc = boot address, havereset
                               until ackhavereset; clrresethaltreq, then ndmreset runs)
Abstract commands              ``debug_abstract.S`` (every GPR read against the model; 64-bit
                               GPR and CSR writes read back; 32-bit read; 128-bit cmderr 2;
                               nonexistent CSR fails; a write of read-only mhartid gives
                               cmderr 3 and leaves s0 the program's, read by a command and
                               checked by the program; write with postexec; abstractauto on
                               data0 filling memory)
Debug region at another base   ``debugbase.bringup-min.<name>``: every debug test above with
                               the bench built with the debug region at 0x1_0000
                               (``WH_DEBUG_BASE``) and with ``AxiNonSecure`` = 1
                               (``WH_AXI_NONSECURE``), Spike compared up to the first
                               instruction there
AxPROT[1] (``AxiNonSecure``)   every top-level run (``wh_tb_axi_chk``): ARPROT[1] and
                               AWPROT[1] of every handshake equal the bench's
                               ``WH_AXI_NONSECURE``, passed to ``wh_core`` (0, and 1 in the
                               ``debugbase.bringup-min.*`` runs)
JTAG transport resets          ``make test-dtm`` (``tb_dtm.sv``, ``wh_dtm`` alone): IDCODE after
                               Test-Logic-Reset and by instruction, dtmcs, DMI writes and
                               reads; the core's reset with the dmi instruction selected and
                               with a read in flight leaves the TAP state and IR (the next DR
                               scan is a dmi access returning the written value), IDCODE and
                               dtmcs; TRST resets the IR to IDCODE
DMI across the core's reset    ``make test-dtm`` (8 seeds): a read whose Update-DR comes
                               just before the core's reset, a read the debug module has
                               taken when it comes (its response lost), a write scanned
                               during it: op 2 or 3, kept on the next scans and in
                               dtmcs.dmistat until dmireset, a read sent meanwhile ignored,
                               the write never performed, and the retried access succeeds
                               with its data; a read whose response crosses when the reset
                               comes and a write sent just after it: op 0 only with the
                               access performed and its data; a read answered before the
                               reset keeps its data; assertions ``DtmOutstandingEnds_A``,
                               ``DtmRespFailedWithoutDm_A``, ``DtmBusyEnds_A``,
                               ``DtmStickyKept_A``
TDO enable and TRST            ``make test-dtm`` (8 seeds from random initial state):
                               power-up with TRST low, the core's reset and TCK stopped
                               (high): tdo and its enable 0 through the resets and 400 core
                               cycles after; TRST in Shift-DR with TCK stopped (low) clears
                               the enable at once; at every TCK rising edge the enable is 1
                               exactly in Shift-IR and Shift-DR; assertions
                               ``DtmTdoOffInTrst_A``, ``DtmTdoOnlyInShift_A``
Program buffer                 ``debug_progbuf.S`` (64/32/8-bit loads against memory and
                               model, stores checked by the program; access fault, illegal
                               instruction and ECALL give cmderr 3 with mcause/mepc/mtval
                               unchanged; EBREAK first)
System Bus Access              ``debug_sba.S`` (while the hart moves data: sbcs fields; 8 to
                               64-bit writes and reads against the bench's memory;
                               autoincrement burst; readonaddr/readondata; the ELF's text;
                               sberror 2 on DECERR and its clear; the program checks what was
                               written)
Single step                    ``debug_step.S`` (over a pair's head then tail, over ECALL to
                               mtvec, with msip pending: stepie 0 retires the instruction,
                               stepie 1 the interrupt or the instruction; steps through the
                               phase loop and through a loop of a divide and a dependent pair,
                               whose pointer is trained while the divide is stepped)
Triggers                       ``debug_trigger.S`` (tselect/tinfo; execute, load, store
                               equal; NAPOT; >= and < chained; a pair's tail; action 0 from
                               U-mode with mcause 3 and mtval; icount 2; no trigger runs to
                               EBREAK)
Data triggers in M-mode        ``trig_data.S`` (action 0, no debugger: load data
                               at 8, 32 and 64 bits, equal, NAPOT, >=, <, mask low and high;
                               a size that does not match; store data at 32 bits and at size
                               0; address and data triggers chained on loads and on stores;
                               the fired load leaves rd, the fired store memory unchanged;
                               a misaligned load's fault before its data trigger; ``tinfo``;
                               last, a store data trigger before a misaligned store's fault;
                               compared with Spike up to the first trigger write, the model
                               checks the rest)
Cache-block operations         ``cbo.S`` (M-mode: clean, flush, inval and zero on dirty,
                               clean and uncached blocks, ``cbo.zero`` of an unaligned
                               address zeroes exactly its block, prefetch hints never trap;
                               S-mode with a page mapped as PMA and as NC (Svpbmt): data
                               reach memory after clean and flush, a store through NC is
                               seen after inval, CBIE 01 makes inval a flush, IO reads;
                               page faults (invalid, A clear, U page without SUM, PBMT 3),
                               no fault on a read-only or D-clear page for management, PMP
                               access faults; PBMT with PBMTE clear; every legal menvcfg
                               enable setting in S and every menvcfg and senvcfg pair in U;
                               tval = rs1 unaligned after the Spike comparison ends, as
                               Spike reports the block's base; last, clean, flush and zero
                               through the NC mapping without a fault: management
                               operations ignore a PBMT downgrade, main memory supports
                               cbo.zero)
Data triggers                  ``debug_dtrig.S`` (mcontrol6 select 1: 64-bit load equal, a word
                               load compared zero-extended, a byte load with size 8, a word
                               store with size 32, store NAPOT, a >= and < chain on store
                               data, a load address trigger chained to a load data trigger,
                               match 4 on a byte store and 5 on a load, LR and SC data,
                               action 0 from U-mode with mcause 3 and mtval; the load's
                               destination and the store's memory unchanged)
ndmreset under traffic         ``debug_ndmreset.S`` (ndmreset while an AXI transaction is in
                               flight, havereset and ackhavereset, the program again to
                               completion)
Debug mode                     ``debug_mode.S`` (dcsr/dpc/dscratch0/dscratch1/DRET illegal
                               outside debug mode; xdebugver, cause, prv WARL, nmip;
                               stopcount; WFI, EBREAK, ECALL and an illegal CSR in the
                               program buffer with mcause/mepc/dpc unchanged; EBREAK entries
                               from M, U and S with ebreakm/u/s, resume in another privilege
                               through dcsr.prv; EBREAK with the bits clear traps)
OpenOCD                        ``openocd.<config>``: ``openocd_target.S`` under
                               ``make debug-sim`` and OpenOCD 0.12 with ``openocd_whistler.cfg`` and
                               ``openocd_session.tcl``: examine, halt, register read and
                               write, 32- and 64-bit memory write and read, a step, a
                               hardware breakpoint hit, resume, reset halt; passes on
                               OpenOCD's output only (every step's line in order), its exit
                               status 0 and the bench's RESULT, within 1200 s
GDB                            ``gdb.bringup-min``: the same bench and GDB (gdb-multiarch)
                               through OpenOCD on a pipe with ``gdb_session.gdb``: reset
                               halt, load (through System Bus Access, the hart just out
                               of reset), a hardware breakpoint hit from the entry,
                               registers read and written, memory read, stepi, the
                               breakpoint again, detach; passes as the OpenOCD check does
Memory-system performance      ``perf_histogram.S``, ``perf_memset.S``, ``perf_memcpy.S``,
                               ``perf_stream_dense.S``, ``perf_stream2.S`` (targets below;
                               each checks its own results: bin counts, read-back, sums)
Debug mode                     ``debug_mode.S`` (model only on the core; two halt requests,
                               one waking a WFI; dcsr/dpc/dscratch0/DRET illegal outside
                               debug mode; in debug mode: xdebugver, cause, dscratch0,
                               prv 2 written as 0, stopcount, WFI, misaligned load, ECALL
                               and illegal CSR to the exception address with mcause/mepc
                               unchanged, EBREAK restart; EBREAK entry from M, S and U with
                               ebreakm/s/u, resume in another privilege through dcsr.prv;
                               single steps over a load, a taken branch and an ECALL;
                               a step with an interrupt pending, stepie clear and set;
                               EBREAK with the bits clear traps)
Privilege at a mode switch     ``fetch_priv.S`` (first fetch after an ecall from U to M with
                               U's translation of mtvec elsewhere in the TLB, after an mret to
                               S at a U page, after an sret to U at an S page, an ecall from
                               U delegated to S)
mip.SEIP                       ``seip_sticky.S`` (software bit, line from the PLIC's S
                               context, CSRRS/CSRRC while the line is high, line dropped)
Polling an interrupt line      ``irq_poll.S`` (mip, then sip with SEI delegated, polled
                               while the mailbox raises and lowers the S external line,
                               24 + 8 rounds with delays sweeping 1..48 cycles, interrupts
                               disabled: each read checked at the level the CSR file had)
Fetch fault tval               ``stval_straddle.S`` (32-bit instruction across into an
                               unmapped page and into non-existent memory: tval = pc + 2)
SFENCE.VMA and fetch           ``sfence_refetch.S`` (code remaps its own page, four forms)
WFI wake-up                    ``wfi_epc.S`` (mepc, and sepc with Sstc, = WFI + 4)
PMP                            ``pmp.S`` (4 KiB NAPOT entries: the lowest matching entry
                               wins; S-mode load, store, AMO and fetch faults with their
                               tval; page walks checked as S loads, faulting with the
                               original access's type; M unchecked by an unlocked entry; a
                               locked entry enforced in M, its pmpcfg and pmpaddr ignoring
                               writes). NA4 is not selectable at the 4 KiB grain and is
                               checked in the ROB bench only; TOR in ``os_kernel.S``
JAL corrected in execute       ``jal_far.S`` (target across the 2 MiB boundary at
                               0x8020_0000, older branches waiting on divides; decode
                               redirects these, the branch unit never corrects one);
                               ``jal_exec_kill.S`` (a JALR trained to 0x8000_0800 rewritten
                               into a JAL to 0x8020_0800: the stale target matches the JAL's
                               bits 20..1 and the pc's bits 63..21, which decode accepts, so
                               only the branch unit corrects it, with older branches
                               waiting on divides and writes in flight; requires
                               ``CovJalKill``)
Return stack                   ``ras_leaf.S`` (16 two-deep leaf calls and coroutine
                               returns: zero mispredicts once trained, EV_BR_MISPREDICT)
Random streams                 ``make test-random`` (seeds 1..8 on both configurations, from
                               random initial state with the same seed, AXI adversary)
Random S and U programs        ``random-su.<config>.<seed>`` (seeds 31..36, both
                               configurations, random initial state with the same seed,
                               AXI adversary): ``wh_rand_priv_program``, fails when a
                               ``COVER-PRIV`` point is not hit or no pair formed in S or U
Interrupt priority, latency    every top-level run (``wh_irq_checker``): cause, pending,
                               enabled and first in priority at the instruction; taken
                               within 32 retirements of being pending and enabled
Grouping on and off            every program runs with grouping on (``prog.*``) and again
                               with grouping off from random initial state
                               (``progalt.*``, seed ``PROGALT_SEED`` = 11); ``make perf``
                               runs the kernels both ways
Random initial state           Verilator's random reset (bench built with ``--x-assign
                               unique --x-initial unique``, run with
                               ``+verilator+rand+reset+2 +verilator+seed+N``): ``progalt.*``
                               (seed 11) and ``random.*`` (seed = stream seed)
Reset under AXI traffic        ``reset.<config>`` (``crc``, reset at cycle 3000 or the first
                               cycle after it with a transaction in flight)
Boot address bits 1:0          ``boot.<config>.<n>`` (``alu.S`` with ``boot_addr_i`` bits 1:0
                               = 2 or 3, ``+boot_addr_low=<n>``): the model, started at the
                               aligned boot stub, checks the first retirement there and
                               Spike the program
Clock-domain crossings         ``make elab``: every ``wh_sync``, ``wh_rst_sync`` and
                               ``wh_fifo_rst`` input and ``ndmreset_o`` is driven directly by
                               a flop or a primary input (Yosys input cones stopped at
                               flops); the one exception, ``jtag_trst_ni`` through an
                               inverter, is named with its reason in ``lint/elab.tcl``
Pipeline view                  ``make pipeview.vision-host``: ``perf_chain1.S`` and
                               ``perf_mispred.S`` with ``PIPEVIEW=1``, each Kanata log
                               checked against the commit log and ``instret`` (see the
                               Pipeline view page; bringup-min not run)
Top-down accounting            ``topdown.<config>``: ``sw_topdown.c`` (built with the
                               ``sw/`` driver) on both configurations, the driver's verdict
                               in the run and ``perf_report.py --topdown`` on its block
                               (retiring + bad speculation + front-end + memory + core =
                               dispatch width x cycles exactly, width of the configuration);
                               ``topdown-kernel.vision-host``: ``crc.c`` through the test
                               helpers' window; ``make perf``: every kernel run;
                               ``wh_topdown_chk``: the five counts add up to DecodeWidth
                               every cycle of every top-level run, no front-end bound slot
                               while rename is not ready, recovery outside a kill or flush
                               only while RN2 is empty, cover of each category, of a
                               back-end stall while decode offers nothing and of a
                               front-end bound cycle with RN2 empty and a group in
                               decode's output register (the sum is true
                               by construction: it cannot show a misplaced slot);
                               in the three top-down checks, the bench's own classifier
                               (``wh_topdown_mon``, from the register reference, "Top-down
                               accounting", on decode's handshake, the ROB allocation, the
                               branch kill and flush, the ROB head and rename's
                               load/store-queue stall event) gives every cycle's five
                               counts, compared with the counters' increments category by
                               category, cycle by cycle (``TOPDOWN-CLASSIFIER`` line: both
                               totals and the cycles that differ). It counts the slots of
                               rename's dispatch stage RN2 (rename unit, "Group handling and
                               timing"): RN2 holds a group from the cycle after decode's
                               handshake until a cycle with decode's ready
Counter driver start and stop  ``topdown.<config>``: ``sw_topdown.c`` after its window:
                               ``wh_perf_start`` clears a preset ``mhpmcounter3`` counting
                               retired instructions, the count lies within 64 of
                               ``minstret``'s advance over the start, a loop and the stop,
                               ``wh_perf_stop`` keeps it through a second loop, counter
                               numbers outside 3..10 are refused; the verdict in the run's
                               block (``branches=1``)
Instruction trace port         ``wh_etrace_chk`` in every top-level run: block order, trap
                               only on the newest block and block 0, itype 0 only on the
                               newest block, sizes, halfwords equal to the commit trace's,
                               the block after a not-taken branch or itype 0 sequential
                               (across cycles); cover of the itype codes and
                               of two blocks in a cycle; the program flow: next row
JALR from x0 on the trace      ``etrace_jalr_x0.S``: JALR x1, x0 and t1 with rs1 = x0 (itype
                               9, 11, 15, target the immediate, each an instruction access
                               fault at the top of the address space), JALR from t2 (10, 8)
E-Trace program flow           ``wh_etrace_checker`` in every top-level run (programs,
                               random streams, reset and debug runs): rebuilds each block's
                               instructions from ``iaddr``, ``iretire`` and the program image
                               (the bench memory at the virtual address; the commit record's
                               encoding where the image differs: paged addresses, the debug
                               program, code written at run time, counted in the ``ETRACE``
                               line), checks every instruction's PC, each trap's cause, tval
                               and PC, ``ilastsize``, that only a block's last instruction is
                               a branch, jump or xRET, its itype from the encoding (the jump
                               classification), and the next block's address after itype 0,
                               4, 5, 9, 11 and 15 (target from the encoding); register jumps,
                               xRETs and traps are checked by the next instruction's PC
Counter cross-check            the same checker at the end of every top-level program run:
                               ``minstret`` and the increments of ``EV_INSTRET``,
                               ``EV_EXCEPTION`` and ``EV_INTERRUPT`` equal the commit stream's
                               retirements, exceptions (any trap without the interrupt flag,
                               debug-mode exceptions included) and interrupts (debug-mode
                               entries are neither), taken at the same cycle; ``minstret`` is
                               not compared in a run that writes ``minstret``,
                               ``mcountinhibit`` or ``dcsr`` or enters debug mode (inhibit,
                               stopcount), the events always. ``wh_counter_check`` (the
                               scoreboard hands it every record it has checked) at the end
                               of every top-level run, from the sums of every event's
                               increments since reset: ``EV_INSTRET`` (its definition:
                               instructions retired) equals the checked retirements,
                               ``EV_EXCEPTION`` and ``EV_INTERRUPT`` the checked exceptions
                               and interrupts; events whose definition counts speculative
                               work are bounded below only: ``EV_TD_DISPATCHED`` (renamed,
                               flushed instructions included) by the retirements,
                               ``EV_BR_RESOLVED`` (resolved, wrong-path branches included)
                               by the retired conditional branches, ``EV_LOAD`` and
                               ``EV_STORE`` (executed, wrong-path and replayed accesses
                               included) by the retired loads and stores; each refusal
                               reason at most ``EV_MOP_REFUSED``,
                               ``EV_STLF`` at most ``EV_LOAD``; ``EV_TD_DISP_RECOVERY`` =
                               ``EV_TD_DISPATCHED`` + ``EV_TD_RECOVERY``; the five slot
                               events add up to W x ``EV_CYCLES`` exactly from the 16th
                               cycle after reset to the end. Instructions in the debug
                               module's region are left out of the lower bounds
Counter events                 ``hpm_events.S``: the eight hpm counters in eight batches
                               over event numbers 0 to 63 around one workload that provokes
                               every documented event (pairs and each refusal reason, a full
                               ROB, issue queue, load and store queue behind a miss, a
                               replay, forwarding, a bank conflict, an ordering violation
                               and a store-set wait on fresh code per batch, branch
                               direction, target and return mispredictions, S-mode TLB
                               misses and walks, an ECALL, a bus error, an interrupt, 40 KiB
                               load and store sweeps, a 34 KiB code sweep); the deltas go to
                               ``wh_hpm_deltas`` and ``wh_counter_check`` requires each
                               documented event to have moved and EV_NONE and 60 to 63
                               (stored as 0) to stay 0; with grouping off pairs and
                               ``EV_MOP_REFUSED`` stay 0 and the three refusal reasons are
                               not checked (the detector is not trained)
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
* histogram ``bins[x[i]]++`` over L1-resident data (4096 byte elements, 256 bins, warm
  pass first): at most 5 cycles an element (``perf_histogram.S``);
* store stream, every doubleword of 256 KiB not in the L1 stored in address order: at least
  4 bytes a cycle (``perf_memset.S``; the region ends when the last store retires);
* memcpy of 64 KiB, source and destination not in the L1: at least 3 bytes a cycle each way,
  bytes copied over cycles (``perf_memcpy.S``);
* streaming loads that miss the L1 with every doubleword loaded (256 KiB): at least 4 bytes a
  cycle (``perf_stream_dense.S``), and the same over two interleaved streams of 128 KiB each
  (``perf_stream2.S``); the one-load-per-line figure stays (``perf_stream.S``);
* kernel suite geometric-mean IPC at least 1.5 (``sort``, ``crc``, ``list``, ``matmul``,
  grouping on). The second versions and grouping off are printed beside it as INFO lines:
  each kernel's IPC with grouping on and off, the on/off ratio, pairs formed and refused,
  and the geometric means of both versions both ways.
* top-down breakdown of every kernel run (``TOPDOWN`` lines: retiring, bad speculation,
  front-end, back-end, memory and core bound in percent of the window's slots): ``make perf``
  fails when a kernel run has no window or its five categories do not add up to 4 x the
  window's cycles exactly (``EXACT`` otherwise). The window is opened before the region's
  start reads and closed after its end reads, by one ``mcountinhibit`` write each
  (``topdown_begin()`` and ``topdown_end()`` of ``dv/tests/common/wh_perf.h``, one
  fixed-size asm statement each from ``wh_topdown.h``); the region's own figures keep their
  reads of the running counters. The assembly programs open no window: the pipeline-view
  check compares ``perf_chain1``'s and ``perf_mispred``'s logs with ``mcycle`` and
  ``minstret``, which a window stops for a few tens of cycles.

Figures measured by make perf
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One ``make perf`` run at vision-host with the 100-cycle memory; its target lines are in the
README, "Measured results". The other lines it prints:

* Kernel suite both ways (INFO lines): geometric mean 1.520 with grouping on, 1.396 off; the
  second, differently written versions (heapsort and merge sort, a bitwise and a table-driven
  CRC, an index-linked list, a tiled matrix multiply) 1.538 on and 1.330 off. Per kernel, IPC
  on / off: sort 1.234 / 1.180, CRC 1.100 / 0.819, list 1.223 / 1.217, matmul 3.218 / 3.228,
  sort2 1.356 / 1.301, crc2 1.428 / 1.114, list2 1.582 / 1.180, matmul2 1.827 / 1.828. How
  stable the kernel figures are has not been shown: runs on near-identical RTL gave sort from
  0.85 to 1.19.
* Memory-system counters (INFO): perf_memset 20,475 store-drain stall cycles, no store refused
  for want of an MSHR, 3,584 lines written back; perf_memcpy 6,980 stall cycles, no load and
  173 store misses refused; perf_stream_dense 4,102 prefetches, 4,095 used, 44 load misses
  refused for want of an MSHR; perf_stream2 4,002 and 4,024, 837 refused.
* Top-down breakdown of the kernels' measured regions (TOPDOWN lines, grouping on, in percent
  of the window's 4 x cycles slots; the five categories of all 16 kernel runs added up to 4 x
  cycles exactly). These figures were measured with an earlier classification; the current
  one (a group's first cycle after a bubble is front-end bound, recovery lasts until the
  dispatch stage holds the new path) moves slots between categories and was not run on the
  kernels. The window includes the region's counter reads and its own opening refetch (a few
  tens of slots).

  =======  ========  ===============  =========  ============  ==========
  Kernel   retiring  bad speculation  front-end  memory bound  core bound
  =======  ========  ===============  =========  ============  ==========
  sort     30.8      44.1             15.9       0.8           8.4
  crc      27.5      6.7              4.4        4.3           57.1
  list     30.5      6.8              2.6        5.4           54.8
  matmul   80.2      3.4              6.6        1.1           8.7
  sort2    33.8      40.0             20.7       1.1           4.4
  crc2     35.6      9.1              6.6        2.3           46.4
  list2    39.4      1.9              8.2        3.3           47.1
  matmul2  45.5      25.3             23.3       1.6           4.3
  =======  ========  ===============  =========  ============  ==========

  ``make topdown.vision-host`` (the ``sw/`` driver's program, a mispredicting, dividing loop)
  and ``make topdown.bringup-min`` print the same breakdown on the bench console.
* Front end per kernel (FRONTEND lines, from ``make perf-frontend``): cycles in which fetch
  offered nothing to a ready decode: sort 17.4 %, CRC 4.6 %, list 2.1 %, matmul 0.9 %, all of
  them accounted for by the refill after mispredicts and decode redirects (4 cycles each); the
  FTQ was never full; mean mispredict recovery 7.64, 8.02, 5.54 and 8.01 cycles.
* Branch prediction (mispredicts per resolved branch in the measured region, INFO): sort
  12.2 %, CRC 8.1 %, list walk 2.6 %, matrix multiply 0.6 %; sort2 12.1 %, crc2 10.6 %, list2
  1.1 %, matmul2 11.6 %.
* ``sim_speed`` read 7,800 to 17,900 core cycles a second in this run.

Simulation speed
~~~~~~~~~~~~~~~~

Target (the specification's): at least 30,000 core cycles a second at vision-host with every
retirement checked by the reference model, measured by ``make run
ELF=build/programs/crc.elf CONFIG=vision-host`` (the ``sim_speed`` field of its ``RESULT``
line: core cycles over the bench's wall-clock time, Spike and the log comparison not
included) and reported with the machine's core count (``nproc``). On a machine loaded by
other jobs the wall-clock figure varies from run to run; a before/after comparison uses the
bench process's CPU time for the same run (``perf stat -e task-clock`` on the ``tb`` binary
with the arguments ``make run`` gives it), alternated between the two builds. ``make run
ELF=build/programs/crc.elf CONFIG=vision-host`` (68,630 core cycles) gave ``sim_speed``
10,356 to 14,116 core cycles a second in three runs on an 8-core machine (``nproc`` 8) shared
with other builds (load average 4); ``--threads 2`` took 20 to 42 s of wall time against 6 to
8 s (not adopted); -O3 was no faster than -O2. The target is missed; the CPU-time figures and
the profile are on the "Known issues" page.

Cover points
------------

Covergroups sit in ``dv/coverage/`` and are sampled by the commit monitor; their results are
read with ``verilator_coverage`` from the coverage database.

* ``cg_retire``: instruction class crossed with privilege;
* ``cg_trap``: exception and interrupt causes, privilege, delegated to S or not;
* ``cg_debug_entry``: debug-mode entries by cause (EBREAK, trigger, halt request, single
  step, halt on reset)
  crossed with the privilege at entry and with whether a single step was in progress (a
  halt at the end of a step);
* ``cg_step``: what a single step executed: ALU, branch, jump, memory or system instruction,
  an exception or an interrupt (with ``dcsr.stepie``);
* ``cg_debug_exc``: exceptions in debug mode, EBREAK or other;
* ``cg_pair``: pair candidates by the tail's kind (ALU, branch, store), from consecutive
  retirements where a single-cycle producer feeds the next instruction. Pairs actually
  formed and refused are counted by the core (``mhpmcounter3``/``4``) and printed per program
  by ``make perf``.

The covergroups sit in the class ``wh_coverage`` (sampled by the scoreboard); the bench is
built with ``--coverage-user`` and each run writes ``coverage.dat`` in its run folder.

Corner cases of the specification: ``wh_core_cov`` (``dv/coverage/``), bound into
``wh_core``, watches rename's dispatch (pairs formed, by head and tail PC; loads' destination
tags), the issue of pairs on the ALU lanes, the merged performance events, the walkers'
D-cache port and the commit trace. Each point is a ``cover property`` and a ``COVER <name>
<count>`` line in ``bench.log``; the counts are also kept in ``wh_dv_pkg::core_cover``, where
the test checks the points a program requires (each corner program requires its own, below).
Pairs are identified by PC among those formed since the last fence.i, so a PC paired once
and refused later is still taken as paired.

=========================  ================================  =================================
Cover point                Program                           Observes / cannot observe
=========================  ================================  =================================
``CovPair*`` (Alu,         every program                     pairs dispatched, by tail kind
Branch, Store)
``CovRef*`` (Cycle,        every program                     refusal events counted by decode
LastArr, Split)
``CovReplayPairHead``      ``corner_ldspec_pair.S``          a replay event within 4 cycles
                                                             of issuing a pair whose head
                                                             reads a load's tag (dispatched in
                                                             the last 256 cycles); cannot see
                                                             which entries were squashed
``CovPageFaultPairTail``   ``corner_pf_tail.S``              a page fault at a pair's tail PC
                                                             right after its head retired
``CovIrqPairSplit``        ``corner_irq_pair.S``             an interrupt at a pair's tail PC
                                                             right after its head retired
``CovOrderViolationWalk``  ``corner_ordv_walk.S``            an ordering violation while the
                                                             walkers' port was active in the
                                                             last 16 cycles; cannot see an A/D
                                                             write (the walker port is a load
                                                             port; the MMU has no A/D update)
``CovSfenceWalk``          ``corner_sfence_fencei.S``        sfence.vma retiring within 16
                                                             cycles of walker activity
``CovFenceiStaleMop``      ``corner_sfence_fencei.S``        fence.i retiring after a store
                                                             over an instruction of a pair
                                                             formed since the last fence.i;
                                                             cannot see the pointer table
``CovDebug*`` (Ebreak,     ``debug_mode.S``,                 debug-mode entries on the trace
Halt, Step)                ``debug_halt.S``                  (cause 17, 19, 20)
``CovDebugHaltPairSplit``  none directed                     a halt entry at a pair's tail PC
                                                             right after its head retired
``CovDebugTrigger``        ``debug_trigger.S``               a trigger entry (cause 18)
``CovDebugResetHalt``      ``debug_reset.S``                 a halt on reset (cause 21)
``CovDebugStepPairSplit``  ``debug_step.S``                  a step entry at a pair's tail PC
                                                             right after its head retired
``CovDebugTrigger-``       ``debug_trigger.S``               a trigger entry or breakpoint at
``PairTail``                                                 a pair's tail after its head
``Debug...`` (bench)       each ``debug_*.S``                counted by the debug sequence
                                                             when it observed the event:
                                                             HaltResume, ResetHalt,
                                                             AbstractAuto,
                                                             ProgbufException, SbaRunning,
                                                             StepTrap, StepIrqMasked,
                                                             StepIrq (not required),
                                                             Trigger* by kind, Stopcount,
                                                             EbreakU/S, NdmresetAxiBusy
                                                             (by the bench at ndmreset)
``CovOrderViolation``      ``ordv_shapes.S`` (10),           cycles with an
                           ``ordv_storeset.S`` (1),          ``EV_ORDER_VIOLATION`` count
                           ``random-mem.*`` (1, bench.log)
``CovStoreSetWait``        ``ordv_storeset.S`` (16)          cycles with an
                                                             ``EV_STORESET_WAIT`` count
``CovBusError``            ``buserr_refill.S`` (8),          cycles with an ``EV_BUS_ERROR``
                           ``buserr_imprecise.S`` (4)        count (precise faults, walk
                                                             errors, the bus-error interface)
``CovBusErrorIrq``         ``buserr_imprecise.S`` (2)        interrupt 24 on the trace
``CovCsrInFlight``         ``csr_nodrain.S``                 a CSR access dispatched behind an
                                                             older instruction of its group
                                                             (so into a non-empty ROB)
``CovIrqAtCsr``            ``csr_nodrain.S``                 an interrupt whose trap PC is a
                                                             CSR access's; cannot see whether
                                                             the access had executed
``CovCsrAfterMispredict``  ``csr_nodrain.S``                 a CSR access in the first group
                                                             dispatched after a mispredict;
                                                             cannot see wrong-path CSR ops
``CovJalKill``             ``jal_exec_kill.S``               a branch kill whose ROB entry
                                                             was last dispatched as a JAL (a
                                                             JAL corrected in execute); a
                                                             JAL decode redirects never kills
=========================  ================================  =================================

A program requires a point with ``REQUIRE_COVER`` (``test_macros.h``: at least once) or
``REQUIRE_COVER_N(point, n)`` (``dv/tests/cases/mem_test.h``: at least ``n`` counts, the
figure in brackets above). The memory-system programs check their counters in the program
only against upper bounds, since Spike's and the model's counters read 0 and the program's
path must be the same on Spike, the model and the core; a count that must be reached is a
cover point.

Bus errors declared by a program: the symbols ``wh_axi_slverr_lo``/``_hi``,
``wh_axi_decerr_lo``/``_hi`` (reads and writes; access faults for the model too, also when it
runs alone), ``wh_axi_rd_slverr_lo``/``_hi`` (reads only) and ``wh_axi_wr_slverr_lo``/``_hi``
(writes only; both unknown to the model) give the bench's AXI slave its error ranges
(``dv/env/wh_error_inject.sv``). Spike sees none of them, so such a program marks the code
from which on only the model checks the run with the labels ``wh_spike_until_begin`` and
``wh_spike_until_end`` (the comparison with Spike stops at the first instruction there, as
for the debug programs).

Sign-off checks
---------------

Formal (``make formal``; each proof is also a check of ``make test``, ``formal.<name>``,
passing only on SymbiYosys' ``PASS``):

* ``wh_fifo``: occupancy, handshakes and data order against a shift-register model
  (k-induction).
* ``wh_rr_arb``: one-hot grant and the fairness bound (k-induction).
* ``wh_async_fifo``: two unrelated clocks (multiclock mode, each clock free to rise at any
  step), one reset source synchronized into both domains and released once; no overflow or
  underflow of the true occupancy, the Gray pointers and their synchronized copies ordered
  between the two sides' pointers, and every value popped in push order (an arbitrary
  tracked push). PDR. A copy with the read side comparing against the unsynchronized write
  pointer fails it.
* ``wh_age_matrix``: a strict total order at every step, the allocation rule against the
  previous order, and the oldest select (k-induction). A copy with the allocation rule
  inverted fails it. The scheduler keeps its own age flops in ``wh_sched_iq`` and does not
  instantiate this cell, so the proof covers the common cell, not the scheduler's copy.
* Not built: the free list (no register lost or given twice across a checkpoint restore) and
  a credit counter (the design has none by that name).

The same properties run as concurrent SVA in the Verilator benches: ``wh_async_fifo_chk``
(Gray steps, no push when full, no pop when empty, fill bounds) and ``wh_age_matrix_chk``
(one-hot select, oldest requester, a total order checked as distinct ranks, the allocation
rule), bound by module type.

Coverage (``make coverage``, the last check of ``make test``): every top-level run records
Verilator line and branch coverage; the check merges the databases of the suite's runs,
prints lines and branches hit per unit of ``rtl/``, the test plan's cover points never hit
(summed from each run's ``COVER`` lines) and the covergroup bins never hit, and fails below
90 % of lines or branches or with a test-plan cover point never hit. Exclusions with their
reasons: ``dv/coverage/exclusions.txt`` (none). The unit benches are not instrumented, so
their runs do not count. Measured over the ``.ci/run`` of commit 1ae4367: 95.3 % of line
points, 95.3 % of branch points, 28 of 28 cover points, 103 of 122 covergroup bins.

Mutants (``make mutants``; each row of ``dv/mutants/mutants.tsv`` is a check
``mutant.<id>`` of ``make test``): see the mutant section below.

Planted-fault cases written for review findings:

* BIU same-line run (``make test-biu``, ``+same_line`` at three clock ratios): one read and
  one write of a line in flight together from either client on eight lines. With the
  read-after-write or the write-after-read line ordering removed from the BIU (on a copy)
  the run fails on data and on ``wh_biu_order_chk``.
* BIU stale-response runs (``make test-biu``, ``+late_last``: RLAST missing on the last beat
  and one more beat with RLAST; ``+early_last``: RLAST on beat 0 and the burst's remaining
  beats after it; ``+dup_b``: a second B for one ID). The bench's slave sends each stale
  response in the window between the core's re-issue of the ID and the new AR or AW being
  accepted on AXI; every client must get its own data or response, every stale response must
  raise one protocol-error record, and no ID may be in flight twice on AXI
  (``wh_biu_axi_id_chk``, ``wh_biu_stale_chk``). On the RTL before the AXI-side in-flight
  table the three runs fail on data, on the error counts and on an ID reused in flight.
* ``buserr_beat.S``: SLVERR on a single beat (first, third, last) of three line refills; a
  load of any beat of those lines must fault and the line is not installed. A copy whose
  MSHRs keep only the first beat's error fails it (the core loads where the model faults).
* ``ckpt_reuse.S``: a branch checkpoint reused by a mispredicting branch while a divide and a
  cache-missing load marked by its earlier owner are in flight (architecture document,
  "Branch masks"): a holder that kept the old bit would kill them and hang the ROB.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 deliberate one-line faults of the RTL,
each as file, line, old text, new text and the check that must fail on it. ``make mutants``
runs them (``mutant.<id>``, one check of ``make test`` each): ``dv/scripts/mutant.sh`` applies
the row to a copy of the repository in ``$(BUILD)/mutants/<id>`` and runs the check there; the
row passes when the check fails. A copy that does not build, or a run that reaches the
wall-clock limit, is no kill.

The lines were drawn once with ``shuf`` (seed 2026) from two pools whose commands the table's
header gives: control lines (conditions, and assignments of valid, ready, enable, kill,
flush, stall, state, hit, request and grant terms; 2,288 lines) and data lines (every other
one-line assignment; 2,993 lines), reset tests and constant loads left out. The first line of
each unit folder in the shuffled order was taken, 15 from each pool, so every folder of
``rtl/`` but one appears in each pool. Each new text is one slip: an inverted condition, a
missing term, a wrong index or operand, an off-by-one. The catching check is the cheapest one
that runs the line in the smallest configuration (a unit bench, else a bringup-min program).

Run (each row once with ``dv/scripts/mutant.sh``, on the RTL the table was drawn from):
21 of 30 killed at first; 24 of 30 with the later checks below. Killed by unit benches: c01, c02, c03, c06, c08, c11, c13, c14, d01, d02,
d03, d04, d05, d06, d09, d10, d11, d12, d13, d14; by a top-level check: d15
(``debug.bringup-min.debug_halt``). Two survivors got new bench phases written from the
units' pages, which kill them: ``test-biu``'s stray run checks that each protocol error names
the stray's AXI ID and direction (d06), and ``test-icache`` checks that a line whose refill
has started, its request killed, survives the next miss in its set (d13). A new program,
``counter_write.S``, reads written minstret, mhpmcounter3 and mcycle values back
(``prog.bringup-min.counter_write`` passes); it does not kill c09.
Three later survivors got checks written from the specifications, which kill them (each
``make mutant.<id>`` run once, exit 0, and the check run on the design, where it passes):

* c04 (the AXI address of a request with its low four bits cleared): ``test-biu`` checks
  every W beat's strobes against the byte lanes its burst's address and size allow (AMBA
  AXI4, narrow transfers and write strobes); the narrow device writes at unaligned
  addresses then fail.
* d08 (the data side's read port of the debug memory returning the instruction side's ROM
  beat): ``debug.bringup-min.debug_dmrom`` reads the 32 debug ROM words with program-buffer
  loads, in ascending and in descending order, and checks them against what the debug
  unit's page says the ROM does (the s0 save in dscratch0 at the halt entry, dscratch1 first
  at the exception entry, AUIPC-relative HALTED, GOING, RESUMING and EXCEPTION writes and the
  FLAGS load, the s0 restore from dscratch0, one FENCE.I and one DRET).
* c07 (a page walk may start in the cycle of an sfence.vma): the MMU bench checks in every
  cycle that ``EV_ITLB_MISS`` and ``EV_DTLB_WALK`` (a walk started) are zero while
  sfence.vma is raised (Memory management unit, "Hazards and flushes": no walk starts in the
  fence cycle), and ``test-mmu-fence-l2.bringup-min`` presents a fetch miss and a load miss
  in the fence's own cycle; the mutated copy starts their walks there (three errors). Its
  answers are the design's: a walk started in the fence cycle probes the L2 TLB only once the
  fence has cleared or scrubbed it, and reads the page-walk cache and the page tables after
  the fence cycle (the data cache holds walker reads after the fence until the older stores
  have drained), so it reads no PTE value from before the fence; the mutated copy's whole
  MMU bench at bringup-min (random part and directed tests, one run) reports 41 walks started
  in fence cycles and no other error.

c10 (a debug-region B response dropped when the bus interface unit answers the same port in
its cycle) was caught by a machine-mode program that stored to data0 after stores evicting
dirty lines; since the debug region takes an access fault outside debug mode that program
is no longer valid and was removed, and only a debug-mode store (from the program buffer)
can meet a write-back's response now: no test provokes that, so c10 survives again.

Survivors, in the known-issues list with their reasons: c05 (``test-dcache-bringup-min``; a
prefetch slot choice), c10 (``debug.bringup-min.debug_sba``), c09
(``prog.bringup-min.csr``, ``test-rob.bringup-min``, ``prog.bringup-min.counter_write``),
d07 (``test-mmu``, ``prog.bringup-min.corner_sfence_fencei``; the mutant only starts a held
fence a cycle earlier, in the compare cycle of the scan before it, where a new fence already
starts, and clears the same entries). Waived (two): c12, a cut at slot 0 that the MOP formation check never
makes (an eqy run over ``wh_decode`` did not finish in 15 minutes, so it is not proved), and
c15, a parameter check that no shipped configuration trips (run against
``elab-bringup-min``). No equivalence proof was run for a survivor.

Not run: ``make mutants`` as a whole; the rows after other units' later changes.

Running
-------

``make test-model`` (model alone against Spike), ``make run ELF=<file> [CONFIG=...]
[GROUPING=...]``, ``make test-programs``, ``make test-random``, ``make perf``. Each run leaves its
commit log, Spike's log, the bench output and ``coverage.dat`` in
``$(BUILD)/run/<config>-<grouping>/<program>/``.

CI and run time
---------------

``.ci/run`` installs what the checks use (``make deps``: the apt packages, ccache among them,
and Spike from PyPI) and runs ``make test`` with ``JOBS`` checks at a time (default: the
number of processors), from a fresh clone with an empty HOME; its last line is
``N passed, N failed``, and any check that cannot run (a missing tool or file, a crash, a
time-out) counts as failed.

``make test`` runs 445 checks: lint and elab of both configurations and the format check, the
two top-level bench builds and the programs, the unit benches (one check per configuration or
variant built), the formal proofs and the model against Spike, every program of
``dv/tests/cases`` on each configuration with grouping on and again with grouping off from
random initial state, 8 random seeds, 4 random load/store seeds and 6 random privileged seeds
(S and U modes, interrupts) on each configuration, the debug tests on each configuration and
again at bringup-min with the debug region at 0x1_0000, the OpenOCD check on both and the GDB
check on bringup-min, the top-down checks, a reset under AXI traffic on each configuration,
the pipeline-view check, the 30 mutants and, last, coverage. The ``.ci/run`` measured below
(441 checks) was of the tree without the register-header test, the trigger-register reset, the
common cell of the FIFOs' cross-domain reset and the test programs' shared trap handler; lint,
elab, ``test-biu``, ``test-rob.bringup-min``, ``test-model``, the four ``csr_header`` checks,
``reset``, ``debug_ndmreset``, ``debug_trigger``, ``trig_data``, ``hirom_exec`` and
``random-su.*.31`` at bringup-min were run on those on their own.

``dv/scripts/run_checks.sh`` keeps one pool of ``TEST_PARALLEL`` slots (``JOBS`` by default:
a check is one simulation thread, or a Verilator build on two threads for a while). The
shared builds (the two top-level benches, then the programs) are queued first; a check on the
top-level bench waits only for the programs and the bench of each configuration its name
holds, so the unit benches, lint, elab and the model run while the benches build, and a
failed bench build fails its dependents without running them. The rest is queued longest
first (``CHECK_ORDER`` in the Makefile, from the per-check times of a full run; every run
writes them to ``build/checks/times.txt``), and a free slot takes the first check that is
ready. A unit bench with several configurations or variants is one check per build
(``test-dcache-<config>[-nopf]``, ``test-sched-<config>``, ``test-decode-<config>``,
``test-fetch-<config>``, ``test-icache-<config>``, ``test-lsu[-order|-ssp]-<config>``), so its
builds run side by side; every phase of every bench still runs.

Verilator's C++ is compiled through ccache (verilated.mk's ``OBJCACHE``; the cache is
``build/ccache``, and the mutants' copies share it). Every bench reuses the objects of
Verilator's run-time library, which are most of a small unit bench's build; a mutant waits
for the check whose build its copy repeats (its catching test, and for a top-level test the
bringup-min bench), so that its copy recompiles only the C++ whose generated code changed.
Verilator groups its output into as many files as build jobs (two), so a mutant of the
top-level bench still recompiles the design's two groups.

The debugger checks (``openocd.<config>``, ``gdb.bringup-min``) spend their time in simulated
JTAG: each DMI access is two 41-bit scans, and each pin write is held 5 ns of simulated time
(tck 100 MHz, the rate of the bench's own JTAG driver). GDB loads the image through System
Bus Access (the hart has just left reset, so no cache holds a line of it) and reads and writes
everything else through the program buffer; OpenOCD does not translate addresses (the
sessions run in M mode). Each check fails when it has not ended within ``DEBUGGER_TIMEOUT``
(1200 s), more than ten times the GDB check's time on a loaded machine.

Measured on an 8-core machine shared with other builds (load average 14 to 24), one run each:

* ``gdb.bringup-min`` (``make debugger-check CONFIG=bringup-min DEBUGGER=gdb``): 194 s with
  tck at 50 MHz and the image loaded through the program buffer (551,203 remote_bitbang
  requests, 1.39 million core cycles), 105 s after (490,603 requests, 0.62 million cycles).
  CI had measured 231 s against the former 240 s limit.
* ``openocd.bringup-min``: 50 s before (the same session started by hand, OpenOCD at debug
  level 3), 31 s after (``make openocd.bringup-min``).
* A mutant on a unit bench, ``mutant.d06`` (``test-biu``): 57 s without the cache
  (``make mutant.d06 OBJCACHE=``, the copy's build 51.6 s), 12 s with it once ``test-biu`` had
  filled it (the build 7.8 s, 15 of 17 compilations from the cache).
* The whole ``.ci/run`` from a fresh clone at 8 checks at a time, on the same machine while a
  synthesis run and other simulations shared it: 441 checks in 3,085 s (440 passed; the one
  failure was the format check of a test file, fixed after), the vision-host bench build
  1,202 s of it. A mutant on the top-level bench with and without the cache was not
  measured apart.

Not run yet
-----------

* The checks that can fail (AXI protocol checker, top-down classifier, exact
  ``EV_INSTRET``, interrupt levels at the CSR file's read, ``CovJalKill``, the Spike
  comparison's store, source-register and marking rules, the random streams' 25 % memory
  mix) were each shown to fail on the fault they are for, planted in a scratch copy of the
  tree (never in the product): ARCACHE changed and WVALID withdrawn while waiting at the top
  level (``AxiArPayloadStable_A``, ``AxiWValidHeld_A``), memory-bound slots counted as core
  bound in ``wh_topdown`` (61,991 cycles differ in ``sw_topdown`` at bringup-min, against
  4,068 unmutated; its categories still add up), ``EV_INSTRET`` counting one more on every
  trap (``deleg.S``), SEIP read one cycle late in ``wh_csr_irq`` (``irq_poll.S``: core 0,
  model 0x200), decode redirecting every JAL whose prediction differs from its target
  (``jal_exec_kill.S``: ``CovJalKill`` not hit), and the Spike comparison on hand-made log
  pairs (a missing store, a compressed instruction that does not read ``x2``, a counter value
  that agrees, a C.MV before a divergence). Before the interrupt-line change ``irq_poll.S``
  failed on the bench with the mismatch it is written for. With these checks the following
  were run: ``random.bringup-min.1`` to ``8`` (memory 29.8 % to 31.8 %),
  ``random-mem.bringup-min.21``, ``random-su.bringup-min.31`` to ``36`` (30.3 % to 43.0 %),
  ``random.vision-host.1`` and ``2``, ``random-su.vision-host.31`` to ``36`` (all failed: an
  interrupt waited more than 32 retirements behind runs of loads and stores at the ROB head;
  the ROB now retires a finished access at the head alone and takes the interrupt on its
  successor, after which ``random-su.vision-host.31`` passes), ``prog.*.irq_poll``, ``prog.*.jal_exec_kill``, ``progalt.bringup-min.irq_poll``,
  ``progalt.bringup-min.jal_exec_kill``, ``prog.bringup-min.hpm_events``,
  ``prog.vision-host.hpm_events``, ``prog.bringup-min.counter_write``,
  ``prog.bringup-min.corner_irq_pair``, ``prog.bringup-min.amo``, ``prog.bringup-min.cbo``,
  ``prog.vision-host.crc``, ``reset.*``, ``random.vision-host.3`` to ``8``,
  ``debug.bringup-min.debug_progbuf``, ``debug_step``, ``debug_halt``, ``debug_ndmreset``,
  ``debug.vision-host.debug_ndmreset``, ``make test-model`` (69 of 70 pass; ``cbo.S``
  differs from Spike in an ``mtval`` value at instruction 16453, as with the comparison
  before these changes), ``topdown.bringup-min``,
  ``topdown.vision-host`` and ``topdown-kernel.vision-host`` (fail: known issue),
  ``make lint-bench`` and ``make lint-format``. The OpenSBI checks (``--warl``) were not run
  with the changed comparison; ``make test`` as a whole was not run.

* The OpenSBI checks are not in ``make test`` (the boot takes about 6.6 million
  instructions: 8 minutes of simulation on bringup-min, about as long on vision-host, then
  Spike's run and the comparison, 6 minutes). ``opensbi.bringup-min`` passed;
  ``opensbi.vision-host`` fails where a load returns an older store's value (known issues
  of the project). ``os_kernel.S`` ran on both configurations with grouping on and off and
  in ``make test-model``; ``make test`` as a whole was not run after it was added.

* On the core (``make run``, vision-host, 100-cycle memory) the new programs were run once
  against the core as integrated when this plan was written; the failures seen are listed
  in the known-issues list of the project, not hidden here.
* AXI errors on main memory (a cacheable refill answered with SLVERR): possible with
  ``+axi_slverr`` but not in the suite, as Spike cannot reproduce it.
* Store access faults from the bus are imprecise on a core that retires a store before its
  write response; ``axierr.S`` expects them precise (as Spike and the model do).
* Flush cover points (mispredict, trap, serialising instruction) and replay cover points.

* Debug mode: the halt points of the debug tests depend on timing, so a halt inside a pair
  (``CovDebugHaltPairSplit``) or at the end of a step (the ``cg_debug_entry`` cross) is not
  aimed at; ``mstatus.MPRV`` in debug mode is modelled but no program observes it (it needs
  paging with MPP below M); ``dcsr.stepie`` set leaves the core free to take the interrupt
  or the instruction as the step's event, and the test accepts either; the random streams
  issue no halt requests; the hit bits, tcontrol and
  the after timing are not tested. Run for this plan: every ``debug.<config>.*`` check,
  ``openocd.<config>`` and ``gdb.bringup-min`` on the tree with the debug module and the
  hart's debug side merged; the failures are in the project's known-issues list (ndmreset
  and the platform-time crossing, the step over a pair on bringup-min, the
  hardware breakpoint through OpenOCD). ``make test`` as a whole was not run.
* ``CovOrderViolationWalk`` stays at 0 until the load-store unit detects ordering
  violations, so ``corner_ordv_walk.S`` fails until then; it sees walks, not A/D writes.
* Programs that leave M-mode open PMP entry 0 and those relying on hardware A/D update set
  ``menvcfg.ADUE``: both fail on a core without those CSRs.
* What was run for this plan's latest additions: ``make test-model`` (every program against
  Spike), every program on both configurations with grouping on (``prog.*``) and with
  grouping off from random initial state (``progalt.*``), ``reset.*``, some ``random.*``
  seeds, one debug program run, ``make lint-bench`` and the format check; ``make test`` as
  a whole was not. On a core without PMP the programs that leave M-mode fail at their first
  PMP write; built with ``-DWH_NO_PMP`` and run with ``+pmp_regions=0`` (diagnosis only) they
  were run to show the failure each directed program is written for.
* ``jal_far.S`` passed on the core as integrated when it was written: the case it is
  written for (a recovery that restores an older branch's register map) did not show.
* ``trig_data.S`` and ``cbo.S`` were written from the specifications before the design's
  data triggers and cache-block operations were merged: on the tree they were added to, the
  core retires the first data-triggered load and takes ``cbo.clean`` as an illegal
  instruction, so both fail (``dv/known_failures.txt``). The last check of ``trig_data.S``
  (a store data trigger before a misaligned store's fault, the specification's priority)
  is where the debug document states a deviation of the design. Zicbop is checked only as
  hints that never trap; no program observes a prefetch. The counter check and
  ``hpm_events.S`` were run on both configurations; ``hpm_events.S`` does not read the
  configurations' sizes: its stalls (ROB, issue queue, FTQ, load and store queue full) are
  long enough for vision-host's. With grouping off (``progalt.*.hpm_events``) it fails:
  ``EV_MOP_REFUSED`` stays 0, where CSR_MWHCTL's description has every candidate refused
  with the reason "disabled" (``dv/known_failures.txt``).
* Bench lint: ``make lint-bench`` runs Verilator ``-Wall`` over the model, the environment
  and the model-only top (waivers with reasons in ``dv/env/wh_bench_lint.vlt``); the bench
  top with the core and the cover monitor is built, not linted.
