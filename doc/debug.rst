Debug unit
==========

The debug unit (``rtl/debug/``, top ``wh_dbg``) is what a debugger plugs into: a JTAG debug
transport module, a debug module for the one hart, and the debug memory region the hart runs
from in debug mode. It follows RISC-V External Debug Support, version 0.13.2 (the version
OpenOCD 0.12 speaks); section names below are that specification's. The hart's side (debug
mode, ``dcsr``, ``dpc``, triggers) is described on the ROB page.

Specification
-------------

* Transport, chosen by the ``wh_core`` parameter ``DmiPort``: 0 (default) the JTAG debug
  transport module ("Debug Transport Module") on the ``jtag_*`` ports, in its own clock
  domain; 1 the flat DMI ports ``dmi_*`` in the core clock domain, for an integrator whose
  system-level debug logic already has a DMI ("Debug Module Interface").
* JTAG TAP: IEEE 1149.1 state machine, 5-bit IR, reset by ``jtag_trst_ni`` or five TCK cycles
  with TMS high. Instructions: IDCODE 0x01 (the value is the ``wh_core`` parameter
  ``JtagIdcode``, default 0x0000_0001: version 0, part 0, manufacturer 0, which no JEDEC
  manufacturer holds; bit 0 must be 1, checked at elaboration), dtmcs 0x10, dmi 0x11, BYPASS
  0x1f; every other IR value selects BYPASS. TDO changes on the falling edge of TCK and is
  driven (``jtag_tdo_oe_o``) only in Shift-IR and Shift-DR; ``jtag_trst_ni`` low clears TDO
  and its enable at once, without TCK.
* dtmcs: version 1, abits 7, idle 3 (Run-Test/Idle cycles the debugger should insert between
  a DMI Update-DR and the next Capture-DR), dmistat (the sticky DMI error), dmireset (clears
  it), dmihardreset (resets the DMI crossing and forgets the request in flight).
* dmi: 41 bits, address 7, data 32, op 2. Update-DR with op 1 (read) or 2 (write) sends the
  request unless one is in flight or a sticky error is set (then the scan is ignored).
  Capture-DR returns the data of the last response and op 0, or op 3 if the request is still
  in flight (which also sets the sticky busy error), or the sticky error. The debug module
  answers every request with op 0. The core's reset keeps the transport's state: a request
  that the debug module held when the reset came, or that reaches the crossing during the
  reset, is not performed and answered with op 2 (failed), which stays in dmistat until
  dmireset, so the debugger retries it; a response the debug module gave before the reset is
  delivered.
* Debug module registers ("Debug Module"), one hart, hart index 0:

  .. list-table::
     :header-rows: 1

     * - Register (DMI address)
       - Implemented
     * - data0, data1 (0x04, 0x05)
       - 32 bits each; also in the hart's memory map at DebugBase + 0x388
     * - dmcontrol (0x10)
       - haltreq, resumereq, ackhavereset, hartsello (10 bits stored; hartselhi and hasel 0),
         setresethaltreq, clrresethaltreq, ndmreset, dmactive. hartreset is not implemented
         (reads 0). With dmactive 0 only dmactive is written.
     * - dmstatus (0x11)
       - version 2, authenticated 1, hasresethaltreq 1, impebreak 1, all/any halted,
         running, unavail (the hart is in reset), nonexistent (hartsel not 0), resumeack,
         havereset; all and any are equal (one selected hart).
     * - hartinfo (0x12)
       - nscratch 1 (dscratch0, for the program buffer's own use within one command;
         dscratch1 belongs to the debug ROM). At DebugBase 0: dataaccess 1, datasize 2,
         dataaddr 0x388. At any other base the data registers are not reachable relative to
         x0, so dataaccess, datasize and dataaddr read 0 (a debugger then uses the abstract
         commands only, which need no address).
     * - abstractcs (0x16)
       - progbufsize 8, datacount 2, busy, cmderr (write 1 to clear)
     * - command (0x17)
       - Access Register (cmdtype 0) only: GPRs 0x1000-0x101f and CSRs 0x0000-0x0fff,
         aarsize 2 (32 bits) or 3 (64 bits), transfer, write, postexec, aarpostincrement
     * - abstractauto (0x18)
       - autoexecdata (2 bits), autoexecprogbuf (8 bits)
     * - progbuf0..7 (0x20-0x27)
       - 8 words, readable; followed by an implicit EBREAK (dmstatus.impebreak 1)
     * - sbcs (0x38)
       - sbversion 1, sbasize 40, sbaccess8/16/32/64, sbaccess, sbautoincrement,
         sbreadonaddr, sbreadondata, sbbusy, sbbusyerror, sberror
     * - sbaddress0, sbaddress1 (0x39, 0x3a)
       - 40-bit address (sbaddress1 holds bits 39:32)
     * - sbdata0, sbdata1 (0x3c, 0x3d)
       - 64-bit data
     * - haltsum0 (0x40)
       - bit 0: hart 0 halted

  Every other address reads 0 and ignores writes (authdata, haltsum1-3, confstrptr,
  hawindow, nextdm 0: no authentication, one debug module).
* Abstract commands: a write of ``command`` (or an access to data or progbuf with its
  autoexec bit) is refused with cmderr 1 while busy, ignored while cmderr is not 0, and
  rejected with cmderr 2 for another cmdtype, an aarsize other than 2 or 3 with transfer, or a
  regno outside the GPRs and CSRs with transfer (FPRs do not exist), and with cmderr 4 if the
  hart is not halted (or has a resume request pending). An exception while the command runs gives cmderr 3. Accesses to
  ``command``, ``abstractcs``, ``abstractauto``, data and progbuf while busy set cmderr 1. An
  aarsize of 2 reads the low 32 bits and writes a sign-extended word (LW).
* System bus access ("System Bus Access"): a write of sbdata0 starts a write; a write of
  sbaddress0 with sbreadonaddr and a read of sbdata0 with sbreadondata start a read;
  sbautoincrement adds the access size after a successful access. No access starts while
  sbbusyerror or sberror is set; an access attempted while sbbusy sets sbbusyerror. An
  sbaccess above 3 gives sberror 4, a misaligned address sberror 3, an address in the debug
  memory region (never on AXI) or an AXI SLVERR or DECERR sberror 2, an access cut by
  ndmreset (which resets the bus interface unit) sberror 7. Accesses go to the bus interface
  unit's third client port and reach AXI while the hart runs; they are machine-mode, device
  (non-cacheable) single transfers and do not look into the data cache: a read sees memory,
  not a dirty line the data cache still holds, and a write is not seen by a line the caches
  hold. A debugger that needs the hart's view reads memory through the program buffer while
  the hart is halted (OpenOCD's ``riscv set_mem_access progbuf sysbus``).

Debug memory region
-------------------

The region is ``wh_cfg_pkg::DebugBase`` (0 in both shipped configurations) to ``DebugBase +
DebugSize`` (4 KiB). The debug ROM and the abstract-command program address the flags and
data registers relative to an AUIPC, so the region works at any 4 KiB-aligned base inside the
device region: the register that holds the address first moves its own value to
``dscratch0`` (the specification's suggested use of the scratch registers). ``wh_dm`` checks
at elaboration that DebugBase is aligned to DebugSize and lies in the device region, that the
ROM entries are the configuration's DebugHaltOffset (0x800) and DebugExceptionOffset (0x808),
and that the abstract-command program runs on into the program buffer. A build sets another
base with the define ``WH_DEBUG_BASE`` (a decimal address); the bench's
``debugbase.bringup-min.<name>`` checks (part of ``make test``) run every debug test with the
region at 0x1_0000. Map (offsets from DebugBase):

.. list-table::
   :header-rows: 1

   * - Offset
     - Contents
     - Hart access
   * - 0x100
     - HALTED: the ROM writes it on every turn of the park loop
     - write (any byte of the word)
   * - 0x104
     - GOING: the ROM takes the go request
     - write
   * - 0x108
     - RESUMING: the ROM takes the resume request
     - write
   * - 0x10c
     - EXCEPTION: an exception in debug mode
     - write
   * - 0x200
     - FLAGS: bit 0 go, bit 1 resume
     - read
   * - 0x330-0x35f
     - abstract-command program (12 words)
     - read, execute
   * - 0x360-0x37f
     - program buffer (progbuf0..7)
     - read, execute
   * - 0x380
     - EBREAK (the implicit one after the program buffer)
     - read, execute
   * - 0x388, 0x38c
     - data0, data1
     - read, write
   * - 0x800-0x87f
     - debug ROM (halt entry 0x800, exception entry 0x808)
     - read, execute

Every other offset reads 0 and ignores writes. Reads have no side effect, so the instruction
cache's line fills and next-line prefetches in the region are harmless.

Debug ROM (``wh_dm_rom``, a constant table of hand-written machine code with its assembly in
the comments). While the hart is halted its s0 waits in ``dscratch0`` and s0 holds an AUIPC
result inside the region.

* Halt entry (0x800, also EBREAK in debug mode): ``csrw dscratch0, s0``, then the park loop.
* Exception entry (0x808): ``dscratch1`` tells whether s0 is the hart's. It is 1 only while
  an abstract CSR write holds the hart's s0 in ``dscratch0`` and the value to write in s0;
  then ``dscratch0`` is kept. Otherwise (an exception in the program buffer, or in a CSR read,
  which traps before it changes a register) s0 at the exception is the hart's (as the program
  buffer left it) and goes to ``dscratch0``. The entry then writes EXCEPTION. Both entries
  clear ``dscratch1``.
* Park loop: writes HALTED and reads FLAGS on every turn. Writing HALTED on every turn lets
  a debug module that was reset (dmactive 0, then 1) while the hart was halted see the halt
  again within one turn, so a debugger that reconnects finds the hart halted and can resume
  it (OpenOCD 0.12 toggles dmactive when it examines a target).
* On go: writes GOING, restores s0 from ``dscratch0``, executes FENCE.I (so no stale
  instruction-cache line or MOP pointer of an earlier program survives) and jumps to 0x330.
* On resume: writes RESUMING, restores s0 and executes DRET.

Abstract-command program (12 words at 0x330, built from the executing command; word 11 is
EBREAK, or a NOP with postexec so that the program buffer at 0x360 follows). The pointer
register p is s0, or s1 when the command accesses s0:

* GPR xN: ``csrw dscratch0, p``, ``auipc p, 0``, ``sd/sw xN`` (read) or ``ld/lw xN``
  (write) at data0 relative to p, ``csrr p, dscratch0``.
* CSR read: ``csrw dscratch0, s0``, ``csrw dscratch1, s1``, ``csrr s1, csr``,
  ``auipc s0, 0``, ``sd/sw s1`` at data0, ``csrr s0, dscratch0``, ``csrr s1, dscratch1``,
  ``csrwi dscratch1, 0``. A CSR that traps does so before s0 or s1 change.
* CSR write: ``csrw dscratch0, s0``, ``csrwi dscratch1, 1``, ``auipc s0, 0``, ``ld/lw s0``
  from data0, ``csrw csr, s0``, ``csrr s0, dscratch0``, ``csrwi dscratch1, 0``. If the CSR
  write traps (a read-only CSR such as ``mhartid``: cmderr 3), the exception entry sees
  ``dscratch1`` = 1 and keeps the hart's s0, so s0 is the hart's value afterwards.
* Without transfer: NOPs (postexec runs the program buffer).

The program returns through EBREAK to the halt entry; the first HALTED write after the
command's GOING ends it (busy 0). An EXCEPTION write while busy sets cmderr 3 first (stores
reach the debug module in program order, so the data write of a read lands before HALTED,
and a HALTED write of the park loop issued before GOING lands while go is still set).
A debugger's program buffer may use ``dscratch0`` within one command (hartinfo.nscratch 1);
its value does not survive the return to the park loop.

Trigger module: data match and the compare rules
------------------------------------------------

The hart's triggers (registers on the register reference page) follow "RISC-V External
Debug Support" version 1.0, "Sdtrig (ISA Extension)": four ``mcontrol6`` triggers
(tselect 0 to ``TriggerCount`` - 1) and one ``icount`` trigger (tselect ``TriggerCount``).
This section gives the implementation's choices where the specification leaves them open,
and where each compare is made in the pipeline.

Register choices (WARL):

* ``tinfo``: version 1 in bits 31:24 (the ratified layout of ``mcontrol6``: ``hit0`` and
  ``hit1``, ``size`` in 18:16, no timing bit) and in ``info`` one bit per type the selected
  trigger supports: 0x0100_0040 on an ``mcontrol6`` trigger (type 6 only: a free trigger
  reads type 6 with no access enabled, so a write of type 15 or 0 never reads back type 15),
  0x0100_8008 on the ``icount`` trigger (type 3, and 15 when it is free). ``tselect`` keeps
  its value when a larger index is written, so ``info`` = 1 (no trigger) is never read.
* ``mcontrol6.select`` (bit 21) is writable: 0 compares the virtual address, 1 the data
  value. With ``select`` = 1, ``execute`` is written as 0 (no instruction-opcode compare).
* ``mcontrol6.size`` (18:16) is writable with 0 (any access), 1 (8-bit), 2 (16-bit),
  3 (32-bit) and 5 (64-bit); 4, 6 and 7 are written as 0. A trigger with ``size`` N other
  than 0 matches only memory accesses of N bits, and execute triggers only instructions of N
  bits (2: a compressed instruction, 3: a 32-bit one; 1 and 5 never match an instruction).
* ``mcontrol6.match`` (10:7) is writable with 0 (equal), 1 (NAPOT), 2 (>=, unsigned),
  3 (<, unsigned), 4 (mask low) and 5 (mask high); every other value is written as 0 (the
  negated matches 8, 9, 12 and 13 are not built). For 4 and 5, with t2 = ``tdata2`` and v
  the compare value: mask low matches when (v[31:0] & t2[63:32]) == t2[31:0], mask high when
  (v[63:32] & t2[63:32]) == t2[31:0] (the specification's text, which does not mask
  t2[31:0]: a pattern bit outside the mask never matches).
* ``hit0`` (22) and ``hit1`` (25) are not implemented and read 0 (the specification allows
  it); ``uncertain``, ``uncertainen``, ``vs`` and ``vu`` read 0. ``tdata2`` keeps all 64
  bits written, for every match type.

Compare value with ``select`` = 1 ("select" and "match" of ``mcontrol6``):

* A load: the value loaded, of the access's size, zero-extended (the memory's bytes, not
  the sign-extended register value). A store: the low N bits of rs2 for an N-bit store,
  zero-extended. LR is a load, SC a store (a failing SC too: the compare is made before the
  SC is performed, which the specification leaves unspecified). AMOs are not compared by
  data (the specification leaves the data of AMOs unspecified): a ``select`` = 1 trigger
  never matches an AMO; address triggers match AMOs as loads and as stores. A load whose
  destination is x0 is compared like any other.
* ``size`` N other than 0 and match 0 to 3: only the low N bits of ``tdata2`` take part (the
  compare uses ``tdata2`` with bits N and up cleared; for NAPOT the ignored low bits are
  still those marked by the trailing ones of the whole ``tdata2``). ``size`` 0: the
  zero-extended value is compared with all 64 bits of ``tdata2`` (so a byte load with
  ``tdata2`` = 0x141 never matches equal). Match 4 and 5 always use the 32-bit halves of
  the zero-extended value and of the whole ``tdata2``, whatever the size.
* Address compare (``select`` = 0): the virtual address of the access's first byte, as
  before.

Chains: a chain fires when every trigger of it matches the same instruction; its members
may mix ``select`` values (an address trigger chained to a data trigger of the same load or
store). Timing is always "before": the instruction that fires a
trigger does not retire, ``mepc``/``dpc`` is its pc, ``mtval`` (action 0) the virtual address
of the access, cause 3 (action 0) or debug-mode entry with ``dcsr.cause`` 2 (action 1); with
both actions firing on one instruction, debug mode is entered.

Where each compare is made (400 MHz: no compare follows the cache's data path in the same
cycle):

* Store data: in pipe 0's address stage of the store's data part (stores issue their
  address and data parts together or apart, in either order), from the registered rs2
  masked to the store's size. Each store-queue entry keeps one match bit per trigger: the
  address part writes the address-trigger matches, the data part the data-trigger matches.
  A chain that fires on address matches alone is the access's exception in the address stage
  as before. Otherwise the store-queue entry's bits are evaluated as chains when the store
  completes through the ordering check's completion port (which waits for the data part):
  a firing chain makes that completion an exception (``tval`` the store's virtual address),
  so the ROB entry is excepting before it can commit, and the store never drains. An SC or a
  device store (performed at the ROB head) is not performed while its entry's chains fire;
  its completion then comes from the same port with the exception.
* Load data: on the load's result. The pipe's write-back stage holds the loaded value in a
  register; the compare is made there (value masked to the size) and registered with the
  load's completion one cycle later, while any load-data trigger is enabled (``load`` and
  ``select`` set, qualified by the privilege like every trigger): so the ROB sees the load
  done only with the compare's outcome and cannot commit it in between. With no load-data
  trigger enabled, loads complete in the write-back stage as before. A firing chain makes
  the completion an exception: the load does not retire (its physical register is written,
  as for any excepting instruction, but the architectural state is not, and the instructions
  after it are flushed); the load itself was performed (a device load's side effects happen),
  as the specification says of data load triggers with timing before.

Priority (the specification's table "Synchronous exception priority"): address triggers and
store data triggers come before misalignment and the access's page and access faults, load
data triggers after every fault (a faulting load has no value). A store whose address part
raises a misalignment, page fault or access fault therefore completes only once its data
part is known (the fault is kept with its owed completion), with the breakpoint when a
chain fires and with the fault otherwise.

What was run for the triggers: ``make test-lsu`` (both configurations; the bench arms a
store data trigger, match 4, and checks every store and SC against it, the specification's
priority included: 115 breakpoints at bringup-min, 103 at vision-host), ``make test-rob``,
``make test-lsu-order`` and ``make test-lsu-ssp`` (bringup-min), ``make lint``, ``make
elab``, the load, store, AMO, misalignment, paging and debug programs on both
configurations, and ``prog.<config>.trig_data``, ``debug.<config>.debug_dtrig`` and
``debug.<config>.debug_trigger`` on both configurations, run on a merge of this design with
the reference model's data-match change (with the model before that change they stop at the
first ``tinfo`` read). Each compare starts from a register (the design's choice
for 400 MHz); the logic was not synthesized, so its timing is not measured.

Routers
-------

``wh_dbg_route`` sits in front of each cache port of the bus interface unit (the instruction
cache's line fills, the data cache's uncached device accesses; the debug region is executable
and uncached in ``wh_mmu_pkg::pma_of``). A request whose address is in the region is served
by the debug memory, every other request passes unchanged. Reads: one region burst at a time
per port, the next accepted in the cycle the last beat is read, one 16-byte beat a cycle into
a one-beat output register (first beat two cycles after the AR handshake). Writes: an order
FIFO of 4 holds each accepted AW's destination so W beats follow their AW; the region's beat
is written at the edge it is taken and its B leaves from a one-entry register. The bus
interface unit's R and B cannot wait and pass at once; the region's R beat or B waits while
the bus interface unit answers the same port. Nothing of the region reaches AXI.

Clock domains and resets
------------------------

* The TAP runs on ``jtag_tck_i``. Its state and IR are reset by ``jtag_trst_ni``
  (asynchronous, active low) through a ``wh_rst_sync`` on TCK, or by the TAP's own
  Test-Logic-Reset (five TCK cycles with TMS high, for a debugger that does not drive TRST);
  never by the core's reset, so a debugger's session (its selected instruction, its TAP
  state) survives a reset of the core. The assertion is immediate, the release happens on the
  second TCK rising edge after TRST is inactive; TCK-domain registers take it on TCK edges.
  The TDO output register (``jtag_tdo_o``, ``jtag_tdo_oe_o``) is the exception: TRST clears
  it asynchronously (IEEE 1149.1 has TRST reset the TAP without TCK), so both outputs are 0
  from TRST on; the synchronized TRST holds its inputs at 0 until it is released, so the
  clear's release never meets a change of the register. ``jtag_trst_ni`` must be low from
  power-up (integration guide, "Debug"): it is the only source of a known TCK-domain state
  before TCK runs.
* DMI crossing: requests and responses cross in two ``wh_async_fifo`` (depth 4) between TCK
  and ``clk_i``. Both halves and the TCK-domain DMI state (busy, sticky error, address,
  data) are reset by TRST or dmihardreset, never by the core's reset. Each asynchronous
  source passes its own ``wh_rst_sync`` in the domain it resets before the sources are ORed
  (TCK side: TRST synchronized to TCK, ORed with the TCK-domain dmihardreset register; core
  side: TRST and dmihardreset each synchronized to ``clk_i``); the core side also stays in
  reset until the TCK side's reset has been released (that level crosses through a
  ``wh_sync``), so before TCK has run (TRST low from power-up) the core side takes nothing
  from the crossing. One request is in flight at a time; a response that arrives with none
  in flight (after dmihardreset) is dropped on the core side. The core side sees the core's
  reset through a ``wh_sync`` (a level without its asynchronous assertion): while it is
  high no request goes to the debug module, the request the debug module held is answered
  with op 2 (its state, and the request, are lost with the reset) unless the debug module
  answers it in that cycle, and a request that arrives is taken from the crossing and
  answered with op 2 without reaching the debug module. Every request so gets exactly one
  response, and op 0 only from the debug module.
  A request reaches the debug module 3 to 4 core cycles after its Update-DR, and its response
  is visible to Capture-DR from the third TCK rising edge after the debug module answers
  (one core cycle later): with TCK well below the core clock, about 3 TCK cycles between
  Update-DR and Capture-DR, the dtmcs idle hint.
* Debug module: the core's reset resets the DMI handshake and dmactive; dmactive 0 resets
  every other register of the debug module (the response to the write that clears it is still
  given).
* ndmreset: dmcontrol.ndmreset, stretched to at least 16 core cycles, resets every unit of
  the core but the debug unit (fetch to ROB, the caches, the MMU, the bus interface unit and
  the routers; the TAP, the DMI crossing and the debug module keep their state) and drives
  ``ndmreset_o`` for the rest of the SoC (core clock domain, active high). The bus interface
  unit resets its AXI-side half through its reset synchronizers, so the AXI fabric should be
  reset with ``ndmreset_o`` too (see the integration document). The hart reports
  ``havereset`` and ``unavail`` while in reset; setresethaltreq keeps a halt request
  (``wh_dbg_if.reset_halt`` set) through the hart's reset until the hart reports the halt, so
  it halts before its first instruction.

Interfaces
----------

* ``wh_dbg``: the ``jtag_*`` and ``dmi_*`` ports of ``wh_core``; ``dbg_o``
  (``wh_dbg_if.dm``: ``halt_req``, ``reset_halt`` out, ``hart_in_reset`` in); the caches'
  ``wh_mem_if`` ports in and out; ``sba_o`` (``wh_mem_if.client``, client 2 of the bus
  interface unit); ``ndmreset_o``.
* ``wh_dm``: ``wh_dmi_if.slave``; two read ports and one write port of the debug memory.
* ``wh_dtm``: the JTAG pins and ``wh_dmi_if.master``.
* ``wh_dbg_if.hart_halted`` is not used: the halted state comes from the ROM's HALTED
  writes (every turn of the park loop) and its RESUMING write.

The ROB takes ``halt_req`` and ``reset_halt`` (``wh_dbg_if.hart``); the debug entry
addresses ``DebugHaltAddr`` and ``DebugExceptionAddr`` of ``wh_csr_pkg`` are DebugBase + 0x800
and + 0x808.

Assertions
----------

Bound checkers in ``dv/assertions/debug/`` (in every top-level bench run): the routers pass
no region address to the bus interface unit, answer every region read with exactly its burst
(the last beat flagged) and every region write with one B, and hold a waiting R beat or B;
the debug module answers every DMI request with exactly one response and holds it until
taken, sets the go flag only for a busy command on a halted hart and never with the resume
flag, and clears both and busy when the hart is reset; the DTM's core side has at most one
request in flight, presents none while it sees the core's reset, forwards the debug module's
response for it, ends a request in flight only with its response (a failure unless the
debug module gave it) and always finds room for it, and its TCK side sends a request only
when idle and without a sticky error, ends busy only with a response and keeps a sticky
error until dmireset; the TDO enable is 0 while TRST is low (sampled on the core clock, so
also with TCK stopped) and otherwise high exactly in Shift-IR and Shift-DR; the
system bus master holds AR, AW and W until ready and has one access in flight. The DMI
crossing FIFOs carry the common cells' FIFO checker.

What was run
------------

For the transport's state across the core's reset and the TDO register's clear by TRST:
``make test-dtm`` (8 seeds), ``make lint``, ``make elab``, every ``debug.bringup-min.<name>``
check, ``openocd.bringup-min`` and ``gdb.bringup-min``, all passing. Before the
change ``make test-dtm`` fails on every seed: the reads sent just before the core's reset or
taken by the debug module at it and the write scanned during it capture op 0 with data 0, a
read whose response crosses at the reset captures op 0 with data 0, TRST in Shift-DR with
TCK stopped leaves ``jtag_tdo_oe_o`` at 1, and at power-up with TCK stopped TDO or its
enable is 1 on seeds 2, 5, 7 and 8. The ``debugbase`` and vision-host checks and the netlist
were not run with this change.

For the AUIPC-relative debug ROM, the trapped CSR write, the park loop's HALTED on every turn
and the transport's resets: ``make lint`` (both configurations, and Verilator and slang on
bringup-min with ``WH_DEBUG_BASE`` = 65536; slang with a misaligned base and with one outside
the device region stops at the elaboration checks), ``make test-dtm`` (fails before the reset
change: the IR read IDCODE after the core's reset), every ``debug.bringup-min.<name>`` check
(``debug_abstract`` fails before the ROM change: s0 read back as the written value after the
trapped ``mhartid`` write), every ``debugbase.bringup-min.<name>`` check (the ROM runs at
0x1_0800), ``debug.vision-host.<name>`` for abstract, halt, progbuf, mode, step and reset,
``openocd.bringup-min`` and ``gdb.bringup-min``, all passing. ``openocd.vision-host`` and the
other ``debug.vision-host`` checks were not run with these changes.

Earlier runs of the unit:
``make lint``, ``make elab``, ``make test-biu``, ``make prog.vision-host.alu`` and
``make prog.bringup-min.crc`` with the debug unit in place (JTAG transport, its inputs idle).
A JTAG session was simulated on bringup-min from a scratch copy of the bench (not part of
the project) that drove the TAP pins with TCK at 50 MHz while ``crc`` ran: IDCODE
0x0000_0001, dtmcs 0x0000_3071, BYPASS, dmactive, dmstatus, hartinfo, abstractcs and sbcs
reads, a halt (allhalted about 3 us after haltreq), abstract reads of a0 and of dpc (the halt
PC), an abstract write and read back of s1, an unimplemented CSR giving cmderr 3, a program
buffer of ``addi s1, s1, 1; ebreak`` run with postexec, a 64-bit system bus write and its
read back as two 32-bit reads with sbreadonaddr, sbreadondata and sbautoincrement, a system
bus write into the debug region giving sberror 2, a resume with allresumeack, ndmreset with
setresethaltreq (unavail and havereset during the reset, the hart halted with dpc at the boot
address), dmihardreset, and a second resume. Its checks were by eye, not self-checking; it
is not a test of the project. The flat DMI port (``DmiPort = 1``) was linted with Verilator and
slang and simulated once the same way (a halt, an abstract read of dpc, a resume). The directed debug tests and the OpenOCD test are the test
plan's and were not written or run with this unit.

OpenOCD
-------

The configuration for the simulation's remote_bitbang server (``make debug-sim``; the port is
``JTAG_PORT``)::

    adapter driver remote_bitbang
    remote_bitbang host localhost
    remote_bitbang port 9824
    transport select jtag
    reset_config none
    jtag newtap whistler cpu -irlen 5 -expected-id 0x00000001
    target create whistler.cpu riscv -chain-position whistler.cpu
    riscv set_mem_access progbuf sysbus
    init
    halt

``-expected-id`` is the ``JtagIdcode`` the core was built with. The TAP is reset by OpenOCD's
TMS sequence (the probe needs no TRST line, as TRST was low from power-up; with
``reset_config trst_only`` the bench's TRST is driven instead).
