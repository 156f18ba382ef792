===========
Integration
===========

This section is for the SoC team that instantiates ``wh_core``. Every port and parameter,
with its width, clock domain and value during reset, is listed in "Ports of wh_core"; this
guide gives the rules that the SoC around the core must keep.

Files
=====

* ``rtl/vision_host.f``: the main configuration. ``rtl/bringup_min.f``: the small one (it adds
  ``+define+WH_CONFIG_BRINGUP_MIN``). Both list packages first, then the interfaces, the units
  and ``rtl/top/wh_core.sv``. Paths are relative to the repository root.
* The RAM wrappers ``wh_ram_1p`` and ``wh_ram_2p`` in ``rtl/common/`` are behavioural models.
  For synthesis on ASAP7 replace them with the versions in ``rtl/common/asap7/``, which map
  arrays over 4,096 bits to the platform's fakeram and fakeregfile macros.
* ``syn/wh_core.sdc``: the clocks, the clock-domain crossings and the I/O delays (see
  "Timing constraints").

Clocks and resets
=================

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``clk_i``
     - core clock, 400 MHz
   * - ``rst_i``
     - core reset, active high, may be asynchronous; hold for at least 8 ``sys_clk_i``
       cycles
   * - ``sys_clk_i``
     - AXI clock, 250 MHz, asynchronous to ``clk_i``
   * - ``sys_rst_i``
     - AXI-side reset, active high, may be asynchronous; hold for at least 8 ``sys_clk_i``
       cycles

Each reset passes through a ``wh_rst_sync`` of its own domain inside ``wh_core``
(asynchronous assertion, release on the second rising edge of the domain's clock), so a raw
power-on or system reset can be wired to both ports. ``jtag_trst_ni`` passes through two, one
in the TCK domain and one in the core clock domain (see "Debug"). Every register of the core
other than those of the reset synchronizers samples the synchronized resets synchronously.
Every unit but the debug unit takes the hart's reset, a register of ``rst_i``'s synchronized
level or dmcontrol.ndmreset: it follows the synchronizer one ``clk_i`` edge later, so it is
released on the third rising edge.

Paths between the domains go through the common cells only:

* the dual-clock FIFOs (``wh_async_fifo``) of the bus interface unit and of the platform-time
  crossing (``wh_csr_time``), between the core and the system clock, and the two of the debug
  transport's DMI crossing, between TCK and the core clock;
* the reset levels of each FIFO's reset cell (``wh_fifo_rst``, in the bus interface unit and
  the platform-time crossing): each domain's synchronized reset reaches the other domain's
  FIFO halves through a two-stage synchronizer (``wh_sync``);
* the debug transport's reset levels: dmihardreset (a TCK-domain register) into the
  asynchronous set of a core-domain ``wh_rst_sync``, and TRST synchronized to TCK into a
  core-domain ``wh_sync`` (the core side waits for the TCK side's release); the core's reset
  reaches no TCK register.

In the bus interface unit and the platform-time crossing nothing enters or leaves a FIFO
half while the other domain holds it in reset, so either reset alone leaves those FIFOs
consistent.

Reset rules:

* Both clocks run during reset: the synchronizers, the cross-domain reset of the FIFO halves
  and the synchronous reset of every register need clock edges.
* Hold times, in cycles of the slower clock (``sys_clk_i``, 250 MHz): hold ``rst_i`` and
  ``sys_rst_i`` for at least 8 ``sys_clk_i`` cycles each (32 ns, 13 core cycles at the
  stated clocks), so that each reset, as a level, crosses the other domain's two-stage
  synchronizer and resets that domain's FIFO halves. The bench holds both for 20 core
  cycles.
* Both resets are normally asserted together and released after both clocks run.
* ``sys_rst_i`` alone (the AXI fabric reset without the core) is allowed only while no AXI
  transaction of the core is in flight: the core side keeps every read and write ID it gave
  out until its response, and a response the reset side lost never comes, so the requester
  would wait for ever. Hold ``rst_i`` with it otherwise. The bus interface unit's checker
  asserts the rule (``BiuSysResetIdle_A``: whenever the core side sees the system reset
  outside a core reset, no ID is in flight).
* ``rst_i`` alone (including dmcontrol.ndmreset) drops the transfers in flight on the core
  side: reset the AXI fabric with it (``sys_rst_i``, or ``ndmreset_o`` into the fabric's
  reset), or a response that arrives for a request made before the reset is dropped and
  reported as a protocol error on the bus-error interface, or, when its ID has been given out
  again meanwhile, taken as the answer to the new request.
* ``ndmreset_o`` must not drive ``rst_i``: it is raised by the debug module, which ``rst_i``
  resets, so the loop would clear dmcontrol.ndmreset and end the reset at once (and lose the
  debugger's session). Wire it to the rest of the SoC only; the core resets its own units
  from dmcontrol.ndmreset internally.

Static inputs
=============

``hart_id_i`` (mhartid) and ``boot_addr_i`` (reset PC) must be stable from before reset
release. Bits 1:0 of ``boot_addr_i`` are ignored: the reset PC and, where mtvec resets to
the boot address, mtvec's reset value are 4-byte aligned (see "Parameters").

Interrupts, time and debug
==========================

``irq_m_ext_i`` (MEIP), ``irq_m_timer_i`` (MTIP), ``irq_m_soft_i`` (MSIP) and ``irq_s_ext_i``
(SEIP) are level-sensitive: an ACLINT drives the machine timer and software lines, a PLIC the
two external lines (its M-mode and S-mode contexts of this hart). They may be asynchronous to
``clk_i``: each passes through a two-flop ``wh_sync`` before any use, so no input port
reaches the trap, flush or counter logic combinationally, and ``mip`` shows a change two core
cycles later. A level must stay high until software clears its source. The supervisor timer
(STIP) comes from software or from the Sstc comparison ``time >= stimecmp``, the supervisor
software interrupt (SSIP) from software (an SBI implementation forwards the ACLINT's); there
are no supervisor timer or software input lines. The core also raises two local interrupts of
its own: the counter overflow (cause 13, Sscofpmf) and the bus-error interrupt (cause 24,
machine level, below the standard interrupts in priority) while ``mbuserr`` holds an
imprecise bus error (see the register page).

``time_i`` is the platform's ``mtime`` in the ``sys_clk_i`` domain. It is sampled every
``sys_clk_i`` cycle into a dual-clock FIFO of the common cells and the last sample is kept in
the core clock domain, 4 to 7 core cycles behind the port (the ROB bench checks 8 at most);
``rdtime`` and the Sstc comparison read that value. ``time_i`` must not run backwards.

Debug: ``halted_o`` is high while the hart is in debug mode. The debug module is the only
source of halt requests; a debugger reaches it through the debug transport (next section).

Clock gating around WFI
=======================

``wfi_o`` is 1 while a WFI waits at the ROB head for an interrupt: every older instruction
has retired, but committed stores may still drain from the store queue, the data cache may
still write back or refill lines, AXI transfers may be outstanding, and the front end may
still fetch down the path after the WFI. The core gates no clock of its own. An integrator
who stops ``clk_i`` while ``wfi_o`` is 1 must know that:

* the interrupt lines are synchronized by ``wh_sync`` registers clocked by ``clk_i``, and the
  wake-up decision (any pending and enabled interrupt, whatever ``mstatus.MIE``) is made in
  the core clock domain: with ``clk_i`` stopped no interrupt reaches the hart. The SoC's
  clock controller must restart ``clk_i`` from the raw interrupt levels (the OR of
  ``irq_m_ext_i``, ``irq_m_timer_i``, ``irq_m_soft_i`` and ``irq_s_ext_i``) and from the Sstc
  comparison, which is inside the core (``stimecmp`` against time): with Sstc in use, do not
  stop ``clk_i``, or wake it from the platform timer before ``stimecmp`` falls due;
* the debug module also runs on ``clk_i``: a halt request from the debugger (JTAG or DMI)
  waits until the clock runs again, so keep ``clk_i`` running while a debugger is attached;
* the AXI side keeps running on ``sys_clk_i``: responses wait in the bus interface unit's
  FIFOs and the platform-time crossing drops samples while its FIFO is full (the core then
  reads the latest time a few cycles after the clock restarts); an error response that
  arrives meanwhile raises the bus-error interrupt only after the clock restarts;
* the core's own wake-up decision is a register of the core clock domain, two synchronizer
  stages and one cycle after the line: the gate opens on the raw level, never on ``wfi_o``
  (which falls only after the clock has run).

The bench never stops ``clk_i``: gating around WFI has not been simulated.

Debug
=====

The debug unit (see "Debug unit") implements RISC-V External Debug Support 0.13.2: a JTAG
debug transport module, a debug module with abstract commands, an 8-word program buffer and
system bus access, and the debug memory region the hart runs from in debug mode.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Description
   * - ``DmiPort`` (parameter, ``bit``, default 0)
     - 0: the JTAG transport on the ``jtag_*`` ports; 1: the flat DMI ports ``dmi_*``
   * - ``JtagIdcode`` (parameter, 32 bits, default 0x0000_0001)
     - the TAP's IDCODE: version 0, part 0, manufacturer 0 (not a JEDEC manufacturer);
       bit 0 must be 1. An integrator sets its own JEDEC code and part number.
   * - ``jtag_tck_i``
     - JTAG clock, its own clock domain, asynchronous to ``clk_i`` (well below the core
       clock: the DMI crossing assumes a few core cycles per TCK cycle)
   * - ``jtag_tms_i``, ``jtag_tdi_i``
     - sampled on the rising edge of TCK
   * - ``jtag_trst_ni``
     - TAP reset, asynchronous, active low; must be low from power-up (see below). The
       core's ``rst_i`` does not reset the TAP or the DMI transport, so a debugger's session
       survives a reset of the core. TRST clears TDO and its enable at once; the TAP's other
       registers take it on TCK edges, and without TCK the DMI crossing stays idle
   * - ``jtag_tdo_o``, ``jtag_tdo_oe_o``
     - TDO, changing on the falling edge of TCK; its output enable, high in Shift-IR and
       Shift-DR only, 0 while ``jtag_trst_ni`` is low (also with TCK stopped)
   * - ``dmi_req_valid_i``, ``dmi_req_ready_o``, ``dmi_req_addr_i`` (7), ``dmi_req_data_i``
       (32), ``dmi_req_op_i`` (2)
     - flat DMI request (``clk_i`` domain, valid/ready; op 1 read, 2 write, 0 no-op)
   * - ``dmi_resp_valid_o``, ``dmi_resp_ready_i``, ``dmi_resp_data_o`` (32),
       ``dmi_resp_op_o`` (2)
     - flat DMI response, one per request, in order (op 0 success)
   * - ``ndmreset_o``
     - the debug module's ndmreset for the rest of the SoC (``clk_i`` domain, active high,
       at least 16 core cycles)

With ``DmiPort = 1`` the JTAG inputs are unused and ``jtag_tdo_o``, ``jtag_tdo_oe_o`` are 0;
with ``DmiPort = 0`` the flat request inputs are unused, ``dmi_req_ready_o`` and
``dmi_resp_valid_o`` are 0.

Driving TRST: ``jtag_trst_ni`` must be low at power-up, as it is the only reset of the
TCK-domain state that needs no TCK: until TRST has been low, ``jtag_tdo_oe_o`` and the DMI
crossing's TCK side are undefined. Where no debugger is attached, tie ``jtag_trst_ni`` low (or
pull it down): the TAP then stays in reset and TDO undriven. With a debug connector, drive it
from the AND of the power-on reset (active low) and the probe's TRST (pulled high when no
probe is connected), so that it is low at power-up whatever the probe does; a probe without
TRST then resets the TAP's state and IR with five TCK cycles with TMS high.

Resets: ``jtag_trst_ni`` (or the TAP's Test-Logic-Reset) resets the TAP; ``jtag_trst_ni`` and
dtmcs.dmihardreset reset the DMI crossing and the transport's DMI state, each source through
its own reset synchronizer; ``rst_i`` resets the debug module but not the transport: a DMI
access that the reset cuts (the request held by the debug module, or one sent during the
reset) is answered with op 2 (failed), sticky until dtmcs.dmireset, so the debugger retries
it. dmcontrol.ndmreset resets every unit of the core except the debug unit (the
hart, the caches, the MMU and the bus interface unit, whose AXI-side half follows through its
reset synchronizers) and raises ``ndmreset_o``: wire ``ndmreset_o`` to the resets of the rest
of the SoC, the AXI fabric included (a response to a request made before the reset is
otherwise dropped as a protocol error, see "Clocks and resets"). Memory contents are not
reset. dmcontrol.dmactive 0 resets the debug module alone.

Debug memory region: ``wh_cfg_pkg::DebugBase`` (0) to ``DebugBase + DebugSize`` (4 KiB), in
the device region. It is served inside the IP (debug ROM, abstract-command program, program
buffer, data registers, the hart's flags; the map is on the debug unit's page) and never
appears on AXI: no slave may be placed there for the core. Debug-mode entry jumps to
``DebugBase + 0x800``, an exception in debug mode to ``DebugBase + 0x808``. The debug ROM
addresses the region relative to AUIPC, so an integrator may move it to any 4 KiB-aligned
base inside the device region (change ``DebugBase``, or define ``WH_DEBUG_BASE`` as a decimal
address for the build); the alignment and the placement are checked at elaboration. At a base
other than 0, hartinfo reports dataaccess 0 (the data registers are not reachable relative
to x0); debuggers use the abstract commands, which need no address.

System bus access: the debug module reads and writes memory over the AXI port (a third client
of the bus interface unit: machine-mode, device single transfers of 1 to 8 bytes, AxPROT[0]
set) while the hart runs. It does not look into the data cache.

OpenOCD: with the JTAG transport, OpenOCD 0.12 drives the core with its ``riscv`` target. The
configuration for the simulation's remote_bitbang JTAG server (``make debug-sim``, TCP port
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

IR length 5; ``-expected-id`` is ``JtagIdcode``. On silicon, replace the first three lines by
the probe's adapter configuration.

AXI4 master
===========

128-bit data, 40-bit addresses, 3-bit IDs (8 read and 8 write IDs), in the ``sys_clk_i``
domain. Cacheable accesses are whole 64-byte lines, INCR bursts of four 16-byte beats; device
accesses are single beats of the access size. AxLOCK is 0: LR/SC and AMOs are performed in the
L1 data cache and are atomic only with respect to this hart (no exclusive or atomic
transactions on AXI). AxPROT[0] marks privileged accesses (M or S mode, page-table walks,
write-backs): a load or a line refill takes the effective privilege of the access that caused
it, a store (also one that drains from the store queue after a return to U mode) the privilege
it executed with, an instruction fetch the privilege of the fetch; AxPROT[1] is ``wh_core``'s
``AxiNonSecure`` parameter (0 by default: every access secure; 1: every access non-secure),
AxPROT[2] marks instruction fetches. AxCACHE is ``4'b1111`` (write-back, allocate) for
cacheable line transfers and ``4'b0000`` (device non-bufferable) for device accesses. The
memory type decides which: main memory through a PMA page (or untranslated) is cacheable; a
device region, and pages of Svpbmt type NC or IO, are accessed as device transfers (NC is not
yet given the normal non-cacheable bufferable encoding ``4'b0011``). Cache-block operations
(Zicbom, Zicboz) cause only line transfers: a refill, or the write-back of a dirty line by
``cbo.clean`` or ``cbo.flush``, whose B response the core waits for before the operation
retires from the store queue, so a device write that software orders after it with a FENCE (a
DMA start) reaches the bus after the data. Every AXI output leaves from a register in the
``sys_clk_i`` domain. Responses on different IDs may return in any order. SLVERR and DECERR
become access faults on the instruction that caused the access (a load, an AMO, LR or SC, a
device access, a fetch, or the access whose page walk failed); a refill that fails is not
installed.

Further rules for the fabric and the slaves:

* No AxQOS, AxREGION or AxUSER ports: tie the fabric's inputs to 0 (QoS 0, region 0).
* W may lead AW. The AW and W channels cross from the core clock through separate FIFOs and
  leave through separate register slices, so the first W beat of a write can appear on the
  port before, with or after its AW. AW never waits for W nor W for AW, so a slave may hold
  WREADY low until it has taken the AW, as AXI4 allows. W beats follow the order of the AWs.
* The hart's device accesses are performed one at a time, non-speculatively: a device load
  or store waits until it is the oldest instruction in the ROB, with no committed store
  ahead of it, and the next device access starts only after its response (R or B). Each is
  a single beat (``AxLEN`` 0) of the access size. The debug module's system bus accesses
  are device transfers too, one at a time, but independent of the hart's.
* Line transfers of cacheable regions may be speculative (see "Memory map", speculative
  reads), up to 8 reads and 8 writes in flight, and complete in any order across IDs.
* There is no coherence with other masters: the L1 data cache is write-back and snoops
  nothing, and the instruction cache keeps its lines until FENCE.I. Software keeps shared
  buffers consistent with the cache-block operations (Zicbom): ``cbo.clean`` or ``cbo.flush``
  on each 64-byte line before a DMA engine reads a buffer, ``cbo.inval`` (or ``cbo.flush``)
  before the core reads what a DMA engine wrote, each followed by a FENCE before the device
  register access that starts or follows the transfer; FENCE.I after a DMA engine writes
  code. Uncached device regions need none of this.

Bus errors that can no longer be reported precisely go to the bus-error interface
(``wh_bus_err_if``, from the bus interface unit to the CSR file): a committed store whose line
refill failed (``BUS_ERR_STORE``, the store's physical address), a write-back with an error
response (``BUS_ERR_WRITEBACK``, the line address), and a response of the slave whose ID is not
in flight on AXI (no AR or AW of that ID accepted since the ID's last transaction ended) or
whose RLAST disagrees with the burst length (``BUS_ERR_PROTOCOL``, the AXI ID in the address
field, bit 3 set for writes; such a response is dropped, or ends its burst with an error; a
response that comes after the ID's next request was accepted is taken as that request's, see
"Bus interface unit", "Errors"). One error a cycle is presented; the CSR file records the
first in its bus-error record.

Commit trace
============

One retirement group per cycle, registered (in cycle C+2 for a retirement decided in cycle C:
the ROB registers its commit decision, and the trace register takes the registered
retirements): for each retired instruction its PC, encoding,
whether it is compressed, its E-Trace ``itype`` (0 none, 4 not-taken branch, 5 taken
branch), and the destination register it writes (its number; register values are not
carried); per group the number retired, the privilege, a trap with
its cause, ``tval`` and PC, and the memory write of the group's store. The trap's PC is the
one it saves in ``mepc`` or ``sepc``: for an interrupt that wakes a WFI or follows a finished
memory access at the ROB head, that instruction retires in the same group and the PC is the
instruction after it. Its fields follow
the names of the Efficient Trace specification where they fit; the specification's own port is
``etrace_*`` (below). A debug-mode entry is shown as a trap with
``interrupt`` = 1 and ``cause`` = 16 + ``dcsr.cause`` (17 EBREAK, 19 halt request, 20 single
step; no interrupt of the core has one of these causes), ``tval`` = 0 and the PC = ``dpc``; the
instructions of the debug program and the DRET are traced as retired instructions in M-mode.

Instruction trace port
======================

``etrace_*``: the instruction trace ingress port of "Efficient Trace for RISC-V" (chapter "Hart
to encoder interface", section "Instruction Trace Interface"), for a trace encoder of that
specification. It carries the same retirements as the commit trace, one cycle later (in cycle
C+3 for a retirement decided in cycle C), in the core clock domain, from registers; a core
reset (or ndmreset) drops the retirements it has not yet shown. There is no valid and no
handshake: a cycle whose blocks all have ``iretire`` = 0 and ``itype`` = 0 is idle, and an
encoder takes every other cycle as it comes.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``etrace_itype_o[b]``
     - 4 per block
     - type of block b's last instruction, or of the trap after it (table below)
   * - ``etrace_iretire_o[b]``
     - 4 per block
     - halfwords of the instructions of block b (1 per compressed, 2 per 32-bit instruction)
   * - ``etrace_ilastsize_o[b]``
     - 1 per block
     - block b's last instruction is 2^ilastsize halfwords (0: compressed, 1: 32 bits)
   * - ``etrace_iaddr_o[b]``
     - 64 per block
     - virtual address (the PC) of block b's first instruction; if the block retires nothing
       and has itype 1 or 2: the PC of the excepting or interrupted instruction
   * - ``etrace_cause_o``
     - 5
     - exception or interrupt code (as written to ``mcause``/``scause`` without the interrupt
       bit); valid with itype 1 or 2
   * - ``etrace_tval_o``
     - 64
     - trap value (as written to ``mtval``/``stval``); valid with itype 1
   * - ``etrace_priv_o``
     - 3
     - privilege of every instruction of the cycle: 0 U, 1 S, 3 M, 4 debug mode
   * - ``etrace_context_o``
     - 16
     - ``satp.ASID`` for every instruction of the cycle

Blocks: ``[b]`` runs over CommitWidth blocks (4 at vision-host, 2 at bringup-min), block 0 the
oldest. The retirements of a cycle are cut after each instruction with a non-zero itype, and
block b holds the instructions after the b-th cut: a block ends with a branch, jump or xRET,
and the last used block may end with any instruction (itype 0) or be followed by a trap
(itype 1 or 2). Blocks are used from 0 upwards; unused blocks have ``iretire`` = 0 and
``itype`` = 0. Within a block the instructions are consecutive in memory: the address of the
last is ``iaddr`` + 2 x (``iretire`` - 2^``ilastsize``).

itype values (the specification's 4-bit encoding; 6 and 7 are not used):

===== =========================================================================================
Value Last instruction of the block, or the event after it
===== =========================================================================================
0     none of the below (only on the last used block of a cycle)
1     exception: a trap taken after the block's instructions (none when ``iretire`` = 0)
2     interrupt, or a debug-mode entry (``cause`` = 16 + ``dcsr.cause``: 17 EBREAK, 19 halt
      request, 20 single step; ``tval`` = 0); an interrupt that wakes a WFI or follows a
      finished memory access at the ROB head: that instruction is the block's instruction
3     MRET, SRET or DRET
4     conditional branch, not taken
5     conditional branch, taken
8     JALR (C.JALR) that links x1 or x5 (not a co-routine swap): uninferable call
9     JAL that links x1 or x5: inferable call
10    JALR x0 (C.JR) from a register other than x1 and x5: uninferable jump
11    JAL x0 (C.J): inferable jump
12    JALR x1 from x5, JALR x5 from x1 (C.JALR x5): co-routine swap
13    JALR (C.JR) from x1 or x5 that links neither: return
14    other JALR (links a register other than x0, x1, x5, from a register other than x1, x5)
15    other JAL (links a register other than x0, x1, x5)
===== =========================================================================================

Parameters an encoder or decoder needs: retires_p = CommitWidth, itype_width_p = 4,
iretire_width_p = 4, ilastsize_width_p = 1, iaddress_width_p = 64, ecause_width_p = 5,
privilege_width_p = 3, context_width_p = 16 (the ASID in bits 15:0); no ``time``, ``ctype``
(a context change is a ``satp`` write, which restarts fetch after it and is precise by
construction), ``sijump``, ``impdef``, ``trigger``, ``halted``, ``reset`` or ``stall``. A trap
is only ever on block 0 (the core takes traps at the ROB head with nothing else retiring, a
woken WFI or a finished memory access at the ROB head excepted). Exceptions in debug mode
are itype 1 with priv 4 and go to the debug program (``DebugExceptionAddr``, or
``DebugHaltAddr`` for EBREAK), not to a trap vector.

Program flow from the port and the program image: start at the first block's ``iaddr``;
within a block, step over ``iretire`` halfwords, reading each instruction's size from the
image; after the block's last instruction, the next instruction (the next block's ``iaddr``,
in this cycle or a later one) is: the next in memory for itype 0 and 4; the target from the
encoding for 5, 9, 11, 15 (the branch or JAL offset); the value of the jump register for 8, 10,
12, 13, 14 and the return address of the privilege left for 3 (not in the image: the next
block's ``iaddr`` gives it); the trap vector of the privilege taking the trap for 1 and 2
(``mtvec``/``stvec``, vectored for interrupts), the debug program in debug mode. Every block's
``iaddr`` is present on the port, so a checker can compare each expected address with it.

Memory map
==========

The physical memory map is ``wh_core``'s parameter ``MemMap`` (type ``wh_cfg_pkg::mem_map_t``):
a table of ``wh_cfg_pkg::MemRegions`` (4) regions and the debug region's base. The MMU's
fetch and load-store checks, the page walker, the data-cache prefetcher and the load-store
unit's cache-block operations all take the attributes of an address from it. Physical
addresses are ``PAddrWidth`` (40) bits: a region may lie anywhere below 1 TiB, above 4 GiB
included.

Each region (``mem_region_t``) has:

* ``valid``;
* ``base`` and ``size``: a naturally aligned power of two of at least 4 KiB (``base`` a
  multiple of ``size``; ``size`` 0 stands for the whole 40-bit space), so a 4 KiB page never
  straddles two regions and the compare is a mask;
* ``cacheable``: 1 for main memory (cached in whole 64-byte lines, idempotent, read
  speculatively and prefetched), 0 for a device region (uncached, non-speculative, one AXI
  transfer per access, in program order);
* ``executable``: instructions may be fetched. The instruction cache reads an executable
  region in whole lines and keeps them until FENCE.I, also when the region is a device
  region: an executable device region must be read-only memory without read side effects (a
  boot ROM), and must answer 4-beat INCR line reads, which carry AxCACHE ``4'b1111`` there
  too (the instruction cache does not know the region's type).

An address outside every valid region raises an access fault (fetch, load, store, AMO, or
the access whose page walk reads it; page tables must lie in a cacheable region), as does a
fetch from a region that is not executable and a fetch through a Svpbmt NC or IO page.
``wh_core`` checks the map at elaboration: every size a power of two of at least 4 KiB, every
base a multiple of its size, no two regions overlapping, the debug region's base 4 KiB
aligned and equal to ``wh_cfg_pkg::DebugBase`` (the debug module's ROM and the debug entry
addresses are built for that constant).

Both shipped configurations use ``wh_cfg_pkg::DefaultMemMap``:

.. list-table::
   :header-rows: 1

   * - Region
     - Base
     - Size
     - Attributes
   * - main memory
     - 0x8000_0000
     - 2 GiB
     - cacheable, executable
   * - device region
     - 0x0
     - 2 GiB
     - device, not executable
   * - debug region
     - 0x0 (``debug_base``)
     - 4 KiB
     - served inside the IP, debug mode only (below)

Speculative reads: every address of a cacheable region may be read without a program access
to it, so the fabric must answer each such read (with OKAY, or with SLVERR or DECERR, never
by hanging), including addresses with no memory behind them:

* the instruction cache's next-line prefetch reads the 64-byte line after a demand miss or
  after a prefetch-buffer hit, inside the demand line's 4 KiB page;
* the data cache's stream prefetcher reads up to its distance in lines beyond a stream of
  demand misses inside a 4 KiB page of a cacheable region; while accesses are untranslated
  (M mode) it continues into the next page when that page is in a cacheable region (the mode
  when the prefetch is issued: a stream trained by S- or U-mode accesses may continue into the
  next physical page after a trap to M mode);
* loads, fetches and page walks on a mispredicted path, before the branch resolves, refill
  lines of cacheable regions (device accesses wait for the ROB head and are never
  speculative).

A prefetch that receives an error is dropped without a trap. A region that holds memory only
in part must therefore be declared as several smaller regions, or the fabric must decode the
whole declared range.

The debug region (``debug_base`` to ``debug_base`` + 4 KiB: the debug module's flags,
program buffer, data registers and debug ROM) takes precedence over a region that contains
it and never appears on AXI. It is readable, writable and executable, uncached, in debug mode
only: the hart's debug ROM, abstract commands and program buffer reach it. Outside debug mode
every access to it from M, S or U mode takes an access fault (instruction, load, or
store/AMO access fault, with mtval or stval the address), as on Spike.

The bench's platform (``dv/tb/tb.sv``) adds a third region: 64 KiB at 0x1_0000_0000, an
executable device region from which ``dv/tests/cases/hirom_exec.S`` runs code.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DmiPort``
     - 0
     - 0: JTAG debug transport; 1: flat DMI ports
   * - ``JtagIdcode``
     - 0x0000_0001
     - IEEE 1149.1 IDCODE of the TAP
   * - ``MemMap``
     - ``DefaultMemMap``
     - physical memory map (see "Memory map")
   * - ``MtvecResetBoot``
     - 1
     - 1: mtvec resets to ``boot_addr_i`` (direct mode), so a trap taken before firmware
       writes mtvec restarts at the boot code instead of faulting for ever in the debug
       region; 0: mtvec resets to ``MtvecResetValue``
   * - ``MtvecResetValue``
     - 0
     - mtvec's reset value when ``MtvecResetBoot`` is 0 (bits 1:0 are taken as 0)
   * - ``AxiNonSecure``
     - 0
     - AxPROT[1] of every AXI access, AR and AW alike (0: secure; 1: non-secure). The
       top-level bench checks it at every handshake with 0, and with 1 in its
       ``debugbase.bringup-min.*`` runs

Timing constraints
==================

``syn/wh_core.sdc`` is the constraint file the SoC carries for the core (times in
picoseconds): three clocks, ``core_clk`` on ``clk_i`` (2,500), ``sys_clk`` on ``sys_clk_i``
(4,000) and ``jtag_tck`` on ``jtag_tck_i`` (20,000), asynchronous to each other, and a budget
on every other port. Ports belong to a clock as follows: ``axi_*``, ``sys_rst_i`` and
``time_i`` to ``sys_clk``; ``jtag_*`` to ``jtag_tck``; every other port, ``rst_i``, the static
inputs and the asynchronous interrupt lines included, to ``core_clk``. The port budget:

* setup: an input and output delay (``-max``) of a fifth of the port's clock period, for the
  neighbouring block's flop and wiring;
* hold: an input delay ``-min`` of 0 (an input may change at the launching edge itself) and
  an output delay ``-min`` of -70, the receiving flop's hold time with no wiring delay
  counted (70 ps: the largest hold constraint of the ASAP7 rising-edge flops over the
  library's slew range at either corner);
* drive and load: every input is driven by ``BUFx2_ASAP7_75t_R`` and every output drives
  3.898 fF, the OpenROAD flow's values for the platform (``ABC_DRIVER_CELL``,
  ``ABC_LOAD_IN_FF``).

Crossings: the clocks are not declared as exclusive groups (OpenSTA would then drop the
max-delay bounds). Instead every path from another clock into a synchronizer register (the
registers named ``sync_q`` of ``wh_sync`` and ``wh_rst_sync``, the asynchronous set included
where a register of another clock drives it) and every path out of an asynchronous FIFO's
storage (``data_q`` of an instance named ``*fifo``) is bounded by ``set_max_delay`` of one
core-clock period with clock latency ignored, so that the Gray pointer bits arrive skewed by
less than a step (the bound also covers a path of the register's own clock); hold checks
between the clocks, removal included, are false paths. Any other path between the clocks keeps the clocks' own setup
relation and is reported as an unsynchronized crossing by the flow's checks. At the SoC
level, keep these bounds on the core's crossing registers, and cut nothing else between the
clocks.

Resets: ``rst_i``, ``sys_rst_i`` and ``jtag_trst_ni`` reach the asynchronous set of reset
synchronizers (``wh_rst_sync``): ``rst_i`` two flops in the core clock domain, ``sys_rst_i``
two in the system clock domain, ``jtag_trst_ni`` four, two in the TCK domain and two in the
core clock domain. Besides, ``jtag_trst_ni`` is the asynchronous clear of the TAP's TDO
register (two falling-edge TCK flops); those paths are timed (recovery and removal). The SDC's one exception for them is a false path from these
three ports to the asynchronous pins of the synchronizer registers, with its reason: the
assertion is asynchronous (it needs no clock), and the synchronizer retimes the release, so
no recovery or removal check from the port is needed. Any other path from these ports stays
timed. The debug transport has one more asynchronous-set synchronizer, set from a register
of the other clock (dmihardreset): a crossing, bounded as above. Every register outside the
synchronizers samples a synchronized reset as data, so its paths are ordinary synchronous
paths of its domain, timed with the rest (a high-fanout net: the flow buffers it after
placement). The SoC's reset controller must hold each reset for the time in "Clocks and
resets".

TDO is launched on the falling edge of TCK, so a probe that samples it on the next rising
edge has half a period; the SDC times it against the rising edge of the full period.

Debugging in simulation with OpenOCD
====================================

``make debug-sim ELF=<program> CONFIG=<config> JTAG_PORT=<n>`` runs the top-level bench with
a remote_bitbang JTAG server on TCP port ``n`` of 127.0.0.1 (``dv/tb/wh_jtag_rbb.c``, the
protocol of OpenOCD's ``remote_bitbang`` adapter) in place of the bench's own debug agent. It
prints ``RBB listening on port n``, waits for the debugger, keeps the core running between
its requests and ends when the debugger quits (OpenOCD's ``shutdown``); the reference model
checks every retirement meanwhile, and ndmreset restarts the program as on a reset. Without
``ELF`` it runs ``dv/tests/cases/openocd_target.S``, a loop that never ends by itself. tck
follows the debugger's pin writes (each held 5 ns of simulated time: tck at most 100 MHz);
srst is not connected: reset the hart with ndmreset (``reset_config none``).

OpenOCD 0.12 configuration (``dv/tests/cases/openocd_whistler.cfg``)::

  adapter driver remote_bitbang
  remote_bitbang host localhost
  remote_bitbang port 9824
  transport select jtag
  reset_config none
  jtag newtap whistler cpu -irlen 5
  target create whistler.cpu riscv -chain-position whistler.cpu
  riscv set_command_timeout_sec 300
  riscv set_reset_timeout_sec 300
  riscv set_mem_access progbuf sysbus
  riscv set_enable_virt2phys off

The time-outs allow for the simulation's speed (a few thousand core cycles per DMI access).
The file in the repository takes the port from the Tcl variable ``WH_PORT``
(``openocd -c "set WH_PORT 9824" -f dv/tests/cases/openocd_whistler.cfg``). The check
``openocd.<config>`` of ``make test`` runs ``dv/tests/cases/openocd_session.tcl`` this way
(examine, halt, register and memory reads and writes, a step, a hardware breakpoint, resume,
reset halt) and checks OpenOCD's output; ``gdb.<config>`` connects GDB through OpenOCD on a
pipe::

  gdb-multiarch -ex "target extended-remote | openocd -c 'set WH_PORT 9824' \
    -f dv/tests/cases/openocd_whistler.cfg -c 'gdb_port pipe'" program.elf
