Registers
=========

The control and status registers of Whistler-CPU, as implemented by ``wh_csr_file`` and
``wh_hpm`` (``rtl/rob/``, ``rtl/perf/``). Fields follow the RISC-V privileged architecture;
this page gives the implemented subset, the writable fields, the reset values and the
implementation choices. ``sw/include/wh_csr.h`` gives the same addresses, fields and event
numbers to software.

Access rules
------------

* Address bits [9:8] give the lowest privilege that may access a register; bits [11:10] = 3
  mark it read-only. A write (CSRRW, or CSRRS/CSRRC with a non-zero source) of a read-only
  register, an access below its privilege, or an access to an address not listed here raises
  an illegal-instruction exception with ``tval`` = the instruction encoding.
* ``cycle``, ``time``, ``instret`` and ``hpmcounterN`` below M need bit N of ``mcounteren``,
  and in U also bit N of ``scounteren``.
* ``satp`` in S-mode with ``mstatus.TVM`` set is illegal.
* ``stimecmp`` below M needs ``menvcfg.STCE`` and ``mcounteren.TM`` (Sstc); it is illegal in
  U.
* The odd ``pmpcfg`` registers (0x3A1, 0x3A3, ... 0x3AF) do not exist on RV64: illegal.
  Every even ``pmpcfg`` (0x3A0-0x3AE) and every ``pmpaddr`` (0x3B0-0x3EF) is accessible in
  M; those past the implemented entries read 0 and ignore writes.
* ``dcsr``, ``dpc``, ``dscratch0``, ``dscratch1`` are accessible only in debug mode (any
  access outside it is illegal); see "Debug mode" in the ROB specification. The trigger
  registers (0x7A0-0x7A4) are machine registers, accessible in M-mode and in debug mode;
  ``tcontrol`` (0x7A5) is not implemented (illegal), see "Trigger module" below.
* A CSR instruction executes at the ROB head, after every older instruction has retired
  (the scheduler selects it only there): it reads the register at execute and writes it when
  it commits. A write with side effects (translation, privilege fields, interrupt enables,
  counter configuration, grouping switch; every register but the trap state, scratch
  registers and counter values listed in the rename specification) is dispatched only into an
  empty ROB and followed by a pipeline flush and a refetch of the next instruction, so every
  side effect applies to the instructions after it. Reads, and writes without side effects,
  do not wait: younger instructions are dispatched and execute behind them, so a counter
  read does not order the instructions around it (``minstret`` read by an instruction counts
  the instructions before it, as the privileged specification defines).

Machine registers
-----------------

==========  ================  ============================================  ==================
Address     Name              Implemented fields (writable unless stated)   Reset
==========  ================  ============================================  ==================
0x300       mstatus           SIE 1, MIE 3, SPIE 5, MPIE 7, SPP 8,          0x0000000A00000000
                              MPP 12:11 (2 reads back as 0), MPRV 17,
                              SUM 18, MXR 19, TVM 20, TW 21, TSR 22;
                              UXL = SXL = 2 fixed;
                              FS, VS, XS, SD, UBE, SBE, MBE read 0
0x301       misa              read-only value: MXL 64, A C I M S U          0x8000000000141105
0x302       medeleg           bits 1-9, 12, 13, 15 (mask 0xB3FE); bit 0     0
                              (instruction address misaligned) is not
                              delegable: with RVC it cannot occur
0x303       mideleg           SSI 1, STI 5, SEI 9, LCOFI 13 (mask 0x2222);  0
                              interrupt 24 is not delegable
0x304       mie               SSIE, MSIE, STIE, MTIE, SEIE, MEIE, LCOFIE    0
                              13, bus-error enable 24 (mask 0x1002AAA)
0x305       mtvec             BASE 63:2, MODE bit 0 (direct, vectored)      see below
0x306       mcounteren        bits 31:0                                     0
0x30A       menvcfg           FIOM 0, CBIE 5:4, CBCFE 6, CBZE 7, ADUE 61,   0
                              PBMTE 62, STCE 63; see below
0x320       mcountinhibit     CY 0, IR 2, HPM3-31 (mask 0xFFFFFFFD)         0
0x323-32A   mhpmevent3-10     event number 57:0 (table below; other values  0
                              store 0), UINH 60, SINH 61, MINH 62, OF 63
                              (Sscofpmf, see below); VSINH, VUINH read 0
0x32B-33F   mhpmevent11-31    read 0, writes ignored                        0
0x340       mscratch          all                                           0
0x341       mepc              63:1 (bit 0 reads 0)                          0
0x342       mcause            all                                           0
0x343       mtval             all                                           0
0x344       mip               see "Interrupt pending bits" below            0
0x3A0       pmpcfg0           pmp0cfg-pmp7cfg, one byte each; see "PMP"     0
0x3A2       pmpcfg2           pmp8cfg-pmp15cfg (vision-host; 0 in           0
                              bringup-min, which has 8 entries)
0x3B0-3BF   pmpaddr0-15       physical address bits 55:2 (53:0); entries    0
                              past PmpRegions read 0
0x7A0       tselect           0..TriggerCount (4); see "Trigger module"     0
0x7A1       tdata1            the selected trigger's control; see below     0x6000000000000000
0x7A2       tdata2            the selected trigger's compare value; all     0
0x7A3       tdata3            read 0, writes ignored                        0
0x7A4       tinfo             read-only: version 1, the trigger's types     see below
0x7B0       dcsr              debug mode only; fields below                 0x40000003
0x7B1       dpc               debug mode only; 63:1, set on debug entry     0
0x7B2       dscratch0         debug mode only; all                          0
0x7B3       dscratch1         debug mode only; all                          0
0x7C0       mwhctl            custom core control, bit 0 GROUPING_OFF       0
0x7C1       mbuserr           custom bus-error record; see below            0
0xB00       mcycle            all                                           0
0xB02       minstret          all                                           0
0xB03-B0A   mhpmcounter3-10   all                                           0
0xB0B-B1F   mhpmcounter11-31  read 0, writes ignored                        0
0xF11       mvendorid         read-only 0 (non-commercial)                  0
0xF12       marchid           read-only 0 (not allocated)                   0
0xF13       mimpid            read-only 0                                   0
0xF14       mhartid           read-only, from the ``hart_id`` input         input
0xF15       mconfigptr        read-only 0 (no configuration structure)      0
==========  ================  ============================================  ==================

``mtvec`` resets to ``boot_addr_i`` in direct mode (``wh_core`` parameter
``MtvecResetBoot`` = 1, the default), or to the parameter ``MtvecResetValue`` (bits 1:0
taken as 0): a trap taken before firmware writes mtvec enters the boot code again, which can
read ``mcause`` to tell a trap from a reset (``mcause`` resets to 0). A reset value of 0 would
send such a trap into the debug region, where every fetch outside debug mode faults again.

Debug region: the debug module's memory region (``DebugBase`` to ``DebugBase`` + 4 KiB, 0x0 to
0xFFF in both shipped configurations) is reachable only in debug mode. Outside debug mode
every access to it, from M, S or U mode, takes an access fault: instruction access fault
(cause 1), load access fault (5), store/AMO access fault (7), with ``mtval`` (``stval``) the
address; a page walk that would read a PTE there faults likewise (integration guide, "Memory
map").

Supervisor registers
--------------------

==========  ===============  ============================================  ==================
Address     Name             Implemented fields                            Reset
==========  ===============  ============================================  ==================
0x100       sstatus          view of mstatus: SIE, SPIE, SPP, SUM, MXR     from mstatus
                             (writable), UXL (read-only)
0x104       sie              mie bits delegated in mideleg                 0
0x105       stvec            BASE 63:2, MODE bit 0                         0
0x106       scounteren       bits 31:0                                     0
0x10A       senvcfg          FIOM 0, CBIE 5:4, CBCFE 6, CBZE 7             0
0x140       sscratch         all                                           0
0x141       sepc             63:1                                          0
0x142       scause           all                                           0
0x143       stval            all                                           0
0x144       sip              mip bits delegated in mideleg; SSIP and       0
                             LCOFIP writable when delegated
0x14D       stimecmp         all (Sstc); STIP = time >= stimecmp while     0
                             ``menvcfg.STCE`` is set
0x180       satp             MODE 63:60 (0 Bare or 8 Sv39; a write with    0
                             another mode is ignored), ASID 59:44,
                             PPN 43:0
0xDA0       scountovf        read-only: bit N = mhpmeventN.OF (N = 3-10);  0
                             below M only where mcounteren bit N is set
==========  ===============  ============================================  ==================

Interrupt pending bits
----------------------

Following "Machine Interrupt Registers" of the privileged architecture:

=====  ========  ===========================================================================
Bit    Name      Source
=====  ========  ===========================================================================
1      SSIP      software bit only (written through mip, or sip when delegated)
3      MSIP      ``irq_m_soft_i``, read-only
5      STIP      ``menvcfg.STCE`` = 1: time >= stimecmp, read-only in mip; STCE = 0: a
                 software bit written through mip (its value is kept while STCE is 1)
7      MTIP      ``irq_m_timer_i``, read-only
9      SEIP      read as the software bit OR ``irq_s_ext_i``; CSRRW, CSRRS and CSRRC write
                 the software bit only, and CSRRS/CSRRC modify the software bit (not the OR)
11     MEIP      ``irq_m_ext_i``, read-only
13     LCOFIP    set when an hpm counter overflows with its OF bit clear (Sscofpmf); written
                 through mip, or sip when delegated. An overflow between a CSR instruction's
                 read and its write is kept.
24     BUSERR    ``mbuserr`` valid bit, read-only: cleared by clearing the record
=====  ========  ===========================================================================

The platform lines pass through a two-flop synchronizer: mip shows a line change two core
cycles later. STIP from the comparison follows time or a stimecmp write one cycle later.

menvcfg and senvcfg
-------------------

WARL fields as the privileged architecture defines them ("Machine Environment Configuration
Register", "Supervisor Environment Configuration Register"); other bits read 0. CBIE written
with the reserved value 10 keeps its previous value. The values go to the units on the
control interface: ADUE selects hardware A/D update (Svadu), PBMTE enables the PTE memory
types (Svpbmt), CBIE/CBCFE/CBZE gate the cache-block operations (Zicbom, Zicboz), STCE enables
the Sstc timer. senvcfg has FIOM, CBIE, CBCFE, CBZE.

The cache-block fields act as the CMO specification's "CSR controls" describe; M mode is never
restricted. The load-store unit reads them when the operation executes:

==========  ========================================================================================
Field       Effect below M (S: menvcfg; U: menvcfg and senvcfg, each must allow it)
==========  ========================================================================================
CBCFE (6)   0: ``cbo.clean`` and ``cbo.flush`` raise an illegal-instruction exception; 1: performed
CBZE (7)    0: ``cbo.zero`` raises an illegal-instruction exception; 1: performed
CBIE (5:4)  00: ``cbo.inval`` raises an illegal-instruction exception; 01: performed as a flush
            (write-back of a dirty line, then invalidate); 11: performed as an invalidate (a dirty
            line is dropped without write-back); 10 is reserved and never held. In U mode 01 in
            either register makes it a flush
==========  ========================================================================================

A write of menvcfg or senvcfg holds the instructions after it at rename until it retires, so
a cache-block operation always sees the value written before it.

PMP
---

``PmpRegions`` entries (16 in vision-host, 8 in bringup-min), grain 4 KiB (G = 10), after
"Physical Memory Protection" of the privileged architecture. ``pmpNcfg``: R 0, W 1, X 2,
A 4:3 (OFF, TOR, NAPOT), L 7; bits 6:5 read 0. WARL choices: A = NA4 is written as NAPOT (NA4
is not selectable with G >= 1); R = 0 with W = 1 is written with W = 0. A set L bit makes the
entry's pmpcfg byte and pmpaddr ignore writes until reset, and for a TOR entry also the
preceding pmpaddr. ``pmpaddrN`` reads bits 8:0 as ones under NAPOT and bits 9:0 as zeros
under OFF or TOR; the stored bits are kept, so a change of A reads them again. The values as
read go to the MMU on the control interface (``pmp_cfg``, ``pmp_addr``), which checks the
accesses.

mbuserr (0x7C1)
---------------

Custom machine-mode record of the first bus error that cannot be reported precisely, from the
memory system's bus-error interface. A committed store is not itself a bus transfer: it
drains into the data cache, and a store that misses merges into the MSHR of its line, whose
refill then writes the line with the store's bytes. When that refill receives SLVERR or
DECERR on a beat after committed stores have merged into it, the line is not installed and
those stores are lost (KIND 0, ADDR the lowest byte the merged stores wrote). The other
records are a write-back whose B response is an error (KIND 1, the line's address) and a
response whose ID or burst length matches no request in flight (KIND 2). Device stores and
the stores of AMO and SC are performed at the ROB head and report their errors precisely,
as access faults.

=======  ==========  ===================================================================
Bits     Name        Function
=======  ==========  ===================================================================
63       VALID       1: an error is recorded; sticky, raises interrupt 24 while set
61:60    KIND        0 committed store lost (its line's refill failed), 1 write-back,
                     2 protocol (unknown ID or wrong RLAST), 3 not used
39:0     ADDR        physical address of the access
=======  ==========  ===================================================================

Other bits read 0. Errors while VALID is set are not recorded. A write of 0 clears the record
(an error in the cycle of that write is recorded); any other value is ignored.

Counter overflow (Sscofpmf)
---------------------------

``mhpmeventN``: OF 63 is set when ``mhpmcounterN`` wraps to 0; if OF was clear, LCOFIP is
set (interrupt 13, delegable to S through mideleg). Software writes OF with the selector. MINH
62, SINH 61 and UINH 60 stop the counter in M, S and U respectively (the privilege of the
cycle in which the event is counted). ``mcountinhibit`` stops ``mcycle`` (CY), ``minstret``
(IR) and each hpm counter; in debug mode with ``dcsr.stopcount`` every counter stops.

dcsr (0x7B0)
------------

Fields of the RISC-V debug specification ("RISC-V External Debug Support", version 0.13.2,
"Core Debug Registers"); bits not listed read 0: ``ebreakvs``, ``ebreakvu`` and ``v`` (no
hypervisor), ``nmip`` (bit 3: the core has no non-maskable interrupt), ``mprven`` (bit 4:
``mstatus.MPRV`` does not apply in debug mode; the specification allows it to be read-only
0).

=======  ==========  ===================================================================
Bits     Name        Function
=======  ==========  ===================================================================
31:28    xdebugver   4, read-only
15       ebreakm     1: EBREAK in M-mode enters debug mode
13       ebreaks     1: EBREAK in S-mode enters debug mode
12       ebreaku     1: EBREAK in U-mode enters debug mode
11       stepie      1: interrupts may be taken during a single step
10       stopcount   1: ``mcycle``, ``minstret`` and the hpm counters stop in debug mode
9        stoptime    1: the ``time`` CSR holds the value it had at the entry while in
                     debug mode (the platform's timer, outside the core, keeps counting;
                     ``time`` shows it again after DRET)
8:6      cause       read-only, the reason of the last entry: 1 EBREAK, 2 trigger (action
                     1), 3 halt request, 4 single step, 5 halt request qualified as a halt
                     on reset (resethaltreq); with several at once, 2 before 1, 1 before 3
                     and 5, those before 4
2        step        1: DRET resumes for one instruction, then debug mode is entered
1:0      prv         privilege at entry, restored by DRET; 2 is written as 0 (U)
=======  ==========  ===================================================================

The debug module's halt request enters debug mode at the next instruction boundary; held
through the hart's reset, it enters before the first instruction retires (``dpc`` = the boot
address). Entry and EBREAK in debug mode jump to ``DebugBase`` + ``DebugHaltOffset``, any
other exception in debug mode to ``DebugBase`` + ``DebugExceptionOffset`` (``wh_cfg_pkg``:
0x800 and 0x808 in the debug module's region). ``dscratch0`` and ``dscratch1`` are scratch
registers for the debug ROM, read/write, reset 0.

Trigger module
--------------

The trigger registers of the RISC-V debug specification ("RISC-V External Debug Support",
chapter "Trigger Module"), with the match-control type 6 (``mcontrol6``) that OpenOCD 0.12 and
Spike also implement. ``tselect`` 0 to ``TriggerCount`` - 1 (``wh_cfg_pkg``, 4) are
``mcontrol6`` address/data match triggers; ``tselect`` = ``TriggerCount`` is one ``icount``
trigger (type 3). A write of a larger ``tselect`` keeps the old value, so a debugger's
enumeration (write, read back, read ``tinfo``) finds TriggerCount + 1 triggers.

``tinfo``: bits 31:24 version = 1 (the trigger module of the specification's 1.0 text, which
defines ``mcontrol6``) and one info bit per type the trigger has: 0x0100_0040 on an
``mcontrol6`` trigger (type 6 only: it is never read as type 15), 0x0100_8008 on the
``icount`` trigger (type 3, and 15 when free). ``tdata3`` (``textra``) reads 0: no context
match.

``tdata1`` common fields: type 63:60, dmode 59. A write whose type is the trigger's own type
sets the fields below; any other type (0 included) frees the trigger: an ``mcontrol6`` trigger
then reads type 6 with every other field 0 except dmode (no access enabled: OpenOCD 0.12 places
hardware breakpoints only on triggers that read type 2 or 6), the ``icount`` trigger type 15; a
free trigger never fires. Out of reset every trigger is free and ``tselect`` is 0, so
``tdata1`` reads 0x6000_0000_0000_0000 (a free ``mcontrol6`` trigger); at ``tselect`` 4 it
reads 0xF000_0000_0000_0000 (the free ``icount`` trigger). dmode is written only in debug mode
(written from M it becomes 0); while a trigger's dmode is 1, writes of its ``tdata1`` and
``tdata2`` from M-mode are ignored. A write that sets dmode on a trigger chained from a trigger
without dmode is ignored, and a write that clears dmode clears chain when the next trigger has
dmode (the specification's rules, so M-mode software cannot take over a debugger's chain).

``mcontrol6`` (tselect 0..3):

=======  ==========  ===================================================================
Bits     Name        Function
=======  ==========  ===================================================================
63:60    type        6
59       dmode       1: only debug mode writes this trigger; needed for action 1
26, 5    uncertain   read 0 (uncertain and uncertainen)
25, 22   hit1, hit0  read 0: not implemented (the specification allows it); the debugger
                     finds the trigger from ``dpc`` or ``mtval``. Every trigger fires before
                     the instruction, which does not retire
24:23    vs, vu      read 0 (no hypervisor)
21       select      0: compare the virtual address; 1: compare the data value loaded or
                     stored (see "Data match" below); with 1, execute is written as 0
18:16    size        0: any size; 1, 2, 3, 5: only 8-, 16-, 32-, 64-bit accesses (2 and 3
                     for execute: 16- and 32-bit instructions); 4, 6, 7 are written as 0
15:12    action      0: breakpoint exception; 1: enter debug mode (only with dmode = 1,
                     else written as 0); other values are written as 0
11       chain       1: the next trigger fires only when this one matches the same access;
                     read 0 on trigger 3 (the icount trigger does not chain)
10:7     match       0 equal, 1 NAPOT (tdata2 marks the low bits ignored by its trailing
                     ones), 2 value >= tdata2, 3 value < tdata2 (unsigned), 4 mask low
                     ((v[31:0] & tdata2[63:32]) == tdata2[31:0]), 5 mask high
                     ((v[63:32] & tdata2[63:32]) == tdata2[31:0]); other values are
                     written as 0
6        m           enable in M-mode
4        s           enable in S-mode
3        u           enable in U-mode
2        execute     match the address of an instruction
1        store       match a store, SC or AMO (an AMO by address only)
0        load        match a load, LR or AMO (an AMO by address only)
=======  ==========  ===================================================================

``icount`` (tselect 4):

=======  ==========  ===================================================================
Bits     Name        Function
=======  ==========  ===================================================================
63:60    type        3 (15 when disabled)
59       dmode       as above
24       hit         set when the trigger fires; writable
23:10    count       decremented by each instruction that retires in an enabled mode; the
                     trigger fires when it reaches 0 (it stays 0)
9        m           enable in M-mode
7        s           enable in S-mode
6        u           enable in U-mode
5:0      action      0: breakpoint exception; 1: enter debug mode (only with dmode = 1)
=======  ==========  ===================================================================

Matching. A trigger matches an access when it is enabled for its kind (execute, load,
store), privilege and size and its compare holds on the address (``select`` 0: the
instruction's pc, or the virtual address of the load or store's first byte) or on the data
value (``select`` 1, below). A chain (triggers with chain set and the
first one after them with chain clear) fires when every trigger of it matches the same
access, with the action of its last trigger. Triggers never fire in debug mode. When several
fire on one access with different actions, debug mode is entered (the specification's
rule when both actions cannot be taken). Execute triggers are compared when the instruction
enters the ROB and taken when it reaches the head, before it executes: ``mepc`` (or ``dpc``)
= its pc, ``mtval`` = its pc, cause 3 (or ``dcsr.cause`` 2). On a macro-op pair each half is
its own ROB entry with its own pc, so a trigger on the tail fires on the tail alone, after
the head retired. Load and store triggers are compared in the load-store unit's address
stage and take priority over that access's misalignment and faults: the access is reported
with the breakpoint (``mtval`` = the virtual address) and performs nothing (a device access
is never started; a cacheable load may read the cache, which has no effect). ``icount``
fires before the next instruction after its count reached 0: a breakpoint exception with
``mepc`` = that instruction and ``mtval`` = 0, or debug mode with ``dpc`` = that
instruction; while it counts, at most one instruction retires a cycle. An instruction that
traps does not retire and does not decrement ``count``.

Re-entrancy of action 0 (the specification's choice between ``tcontrol`` and the interrupt
enables): an action-0 trigger fires in M-mode only while ``mstatus.MIE`` is set, and in
S-mode, when ``medeleg`` sends breakpoints to S, only while ``mstatus.SIE`` is set. The trap
clears the enable, so the handler does not trigger again; ``tcontrol`` is not implemented.
Action-1 triggers are not affected.

Why the enables can be precomputed: every change of privilege, debug mode, ``mstatus`` or a
trigger register flushes the pipeline (traps, xRET and DRET flush; CSR writes to these
registers serialize), so a match computed for an instruction in flight stays valid until it
reaches the head. ``medeleg`` is written without a flush but matters only in S-mode, which no
instruction behind an M-mode ``medeleg`` write reaches without a flush.

Data match (``select`` = 1). The compare value is the value loaded (the access's bytes,
zero-extended, not the sign-extended register value) or the low bits of rs2 stored, of the
access's size; LR is a load, SC a store (a failing SC too), AMOs are not compared by data
(the specification leaves their data unspecified). With ``size`` N other than 0 and match 0
to 3 only the low N bits of ``tdata2`` are compared; with ``size`` 0 the whole ``tdata2``;
match 4 and 5 use the 32-bit halves of the zero-extended value and of the whole ``tdata2``.
A chain may mix address and data triggers of one load or store. A data trigger fires before
the instruction, which does not retire: ``mepc``/``dpc`` is its pc, ``mtval`` the access's
virtual address. A load data trigger is taken after the load's faults (a faulting load has
no value) and the load was performed (a device load's side effects happen, as the
specification says of timing before); a store data trigger is taken before the store is
performed (an SC or device store is not performed at all) and before a misalignment, page
fault or access fault of its address. Where the compares are made: the debug unit's page
("Trigger module: data match and the compare rules").

User registers
--------------

``cycle`` 0xC00, ``time`` 0xC01 (the platform's ``time_i``, crossed into the core clock
domain, 4 to 7 core cycles behind it), ``instret`` 0xC02,
``hpmcounter3``-``hpmcounter10`` 0xC03-0xC0A (``hpmcounter11``-``31`` read 0): read-only
aliases of the machine counters, subject to the counter-enable rules.

CSR_MWHCTL (0x7C0)
------------------

Custom machine-mode read/write register.

=====  ==============  ======================================================================
Bit    Name            Function
=====  ==============  ======================================================================
0      GROUPING_OFF    1: decode forms no macro-op pairs, and the detector neither trains
                       the MOP pointer table nor counts refusals (EV_MOP_REFUSED and its
                       reasons stay 0); 0: grouping on. For A/B measurements.
63:1   reserved        read 0, writes ignored
=====  ==============  ======================================================================

Traps
-----

Interrupt priority: MEI, MSI, MTI, SEI, SSI, STI, LCOFI, then the bus-error interrupt 24
(machine level, not delegable, below the standard ones); machine-level interrupts before
supervisor-level ones. A machine-level interrupt is enabled when the privilege is below M or
``mstatus.MIE`` is set; a delegated one when the privilege is U, or S with ``mstatus.SIE``.
An exception is delegated to S when the privilege is below M and its ``medeleg`` bit is set.
``xtval``: the faulting address for memory faults (from the LSU), the pc for fetch faults and
EBREAK, the instruction encoding for illegal instructions, 0 for ECALL and interrupts. In
vectored mode an interrupt goes to BASE + 4 x cause.

Top-down accounting
-------------------

Every cycle gives W = DecodeWidth dispatch slots at rename's dispatch stage RN2 (4 at
vision-host, 2 at bringup-min; rename unit, "Group handling and timing": RN2 holds the group
that rename takes slots from, and decode's output register, which RN1 works on, is not part
of it), and ``wh_topdown`` (``rtl/perf/``) counts each slot in exactly one of five events, so
that over any window they add up to W x cycles exactly. Rename is ready for decode's input
(``decode_i.ready``) in a cycle where RN2 is empty or takes its last slots, except in a kill or
flush cycle; so outside recovery, rename is not ready exactly when RN2 holds instructions it
does not take in that cycle.

* ``EV_TD_DISPATCHED`` (54): slots of instructions rename dispatched into the ROB (each half
  of a macro-op pair is one slot).
* ``EV_TD_RECOVERY`` (55): empty slots of a recovery cycle: the cycle of a branch kill or a
  full flush (trap, interrupt, refetch, ordering violation, serialising CSR write, xRET,
  FENCE.I, SFENCE.VMA), and every following cycle until RN2 holds an instruction of the new
  path (a cycle in which the first group of the new path is in decode's output register and
  RN2 is still empty is a recovery cycle).
* ``EV_TD_MEMORY`` (57): empty slots of any other cycle in which the back end could not take
  them: rename was not ready for decode's input, whether or not decode offered a group, that
  is RN2 held instructions it did not take (a full ROB, issue queue, free list or checkpoint
  pool, a wait for the ROB to drain, a FENCE holding loads, a run ended by a serialising
  instruction), when the ROB head is a load, store or AMO that does not retire in that cycle
  (a cache miss, a page walk, a store waiting to drain) or rename waits for load or store
  queue entries.
* ``EV_TD_CORE`` (58): empty slots of such a cycle otherwise.
* ``EV_TD_FRONTEND`` (56): empty slots the back end could have taken: those of any other
  cycle, in which rename was ready for more: RN2 took every instruction it held or held none
  (decode offered nothing, or a group shorter than W, or the rest of a group split earlier,
  or a group that is in decode's output register while RN2 is empty, as in the first cycle of
  a group after a bubble). Back-end stalls are classified first, so a cycle in which decode
  offers nothing while RN2 holds a group it cannot take is back-end bound, not front-end
  bound.
* ``EV_TD_DISP_RECOVERY`` (59): ``EV_TD_DISPATCHED`` + ``EV_TD_RECOVERY`` in one counter, so
  that the breakdown needs four programmable counters.

The breakdown over a window of C cycles, with R = ``minstret`` (instructions retired):

* slots S = W x C
* retiring = R
* bad speculation = ``EV_TD_DISPATCHED`` - R + ``EV_TD_RECOVERY`` = ``EV_TD_DISP_RECOVERY`` - R
* front-end bound = ``EV_TD_FRONTEND``
* back-end bound = memory bound + core bound = ``EV_TD_MEMORY`` + ``EV_TD_CORE``
* retiring + bad speculation + front-end bound + back-end bound = S exactly.

Bad speculation counts the slots of instructions dispatched and later flushed (dispatched minus
retired) plus the recovery slots. It is exact when nothing is in flight at the window's edges,
which a window opened and closed by one ``mcountinhibit`` write each gives: that write (counter
configuration) is renamed only into an empty ROB and flushes what follows it, so every
instruction dispatched in the window retires or is flushed in it. Such a window also starts and
stops every counter in the same cycle, which the exact sum needs; counters read one after the
other while running are not from one cycle. The increments are registered (a cycle's slots are
counted one cycle later, the first cycle after a window opens counts the cycle of the opening
write), so the sum stays exact and the bad-speculation count stays that of the window's
instructions. The opening write's own flush and refetch are recovery slots of the window, and
the closing write's wait for an empty ROB is back-end bound: a window has a few tens of slots
of its own. The privilege filters (MINH, SINH, UINH) apply to the counting cycle, one cycle
after the slots. ``sw/wh_perf.c`` (``wh_topdown_begin``, ``wh_topdown_end``) opens and closes
such a window and computes the breakdown; the C kernels' measurement helpers do the same around
each measured region (``make perf`` prints the breakdown of each kernel run). A window stops
every counter for a few tens of cycles at each end (the CSR accesses that open and close it),
so ``mcycle`` and ``minstret`` then fall behind the cycles and retirements of the whole run.

Performance events
------------------

Values of ``mhpmeventN``; each counts the increments its owning unit reports per cycle.

=====  ====================  ==============================================================
Value  Name                  Counts
=====  ====================  ==============================================================
0      EV_NONE               nothing
1      EV_CYCLES             cycles
2      EV_INSTRET            instructions retired (each half of a pair counts)
3      EV_FETCH_BUBBLE       decode had a free slot and fetch delivered nothing
4      EV_ICACHE_MISS        instruction cache misses
5      EV_ITLB_MISS          instruction TLB misses (a walk started for a fetch)
6      EV_BR_RESOLVED        branches resolved
7      EV_BR_MISPREDICT      branches mispredicted
8      EV_DECODE_REDIRECT    redirects of fetch by decode
9      EV_MOP_PAIRED         macro-op pairs dispatched by rename
10     EV_MOP_REFUSED        candidate pairs refused, any reason
11     EV_MOP_REF_CYCLE      refused: the pair would create a dependence cycle
12     EV_MOP_REF_LASTARR    refused: the tail would wait on a last-arriving operand
13     EV_MOP_REF_SPLIT      refused: the tail is not in the same rename group
14     EV_RENAME_STALL       cycles rename held a group by a full ROB, issue queue, load or
                             store queue, free list or checkpoints
15     EV_ROB_FULL           rename stall cycles with the ROB full
16     EV_IQ_FULL            cycles the issue queue cannot take a dispatch group
                             (scheduler)
17     EV_LSQ_FULL           rename stall cycles with the load or store queue full
18     EV_ISSUED             issue-queue entries issued
19     EV_SCHED_REPLAY       dependents squashed and replayed
20     EV_LOAD               loads executed
21     EV_STORE              stores executed
22     EV_DCACHE_MISS        data cache misses
23     EV_MSHR_FULL          cycles with every MSHR busy
24     EV_BANK_CONFLICT      data cache bank conflicts
25     EV_STLF               loads forwarded from the store queue
26     EV_ORDER_VIOLATION    memory ordering violations (reports of a load that read before
                             an older store to its bytes had its address)
27     EV_DTLB_MISS          data TLB misses
28     EV_PAGE_WALK          page walks that read the page tables (summed over the walkers)
29     EV_EXCEPTION          exceptions taken
30     EV_INTERRUPT          interrupts taken
31     EV_AXI_READ_BEAT      AXI read data beats
32     EV_AXI_WRITE_BEAT     AXI write data beats
33     EV_WRITEBACK          dirty lines written back
34     EV_FTQ_FULL           cycles the fetch target queue is full
35     EV_ICACHE_PREFETCH    instruction-cache prefetch refills sent to memory
36     EV_BR_MISP_DIR        conditional branches mispredicted in direction
37     EV_BR_MISP_TARGET     jumps and taken branches mispredicted in target
38     EV_BR_MISP_RETURN     returns mispredicted
39     EV_MISP_RECOVERY      cycles from a mispredicting branch's resolution to the select
                             of its first correct-path instruction (divide by
                             EV_BR_MISPREDICT for the exact mean)
40     EV_STALL_IQ           rename cycles held by a full issue queue
41     EV_DTLB_WALK          page walks started for a data-side TLB miss
42     EV_REPLAY_MISS        loads whose speculative wakeup was withdrawn because the data
                             cache missed (their dependents in flight are squashed and
                             replayed: EV_SCHED_REPLAY)
43     EV_REPLAY_CONFLICT    ... because the data cache did not answer (a bank conflict or a
                             refused request)
44     EV_REPLAY_TLB         ... because the data TLB missed (other withdrawals: a waiting
                             store, a device load, a fault, a kill, counted by none of the
                             three)
45     EV_LQ_FULL            cycles the load queue has no free entry
46     EV_SQ_FULL            cycles the store queue has no free entry
47     EV_STORESET_WAIT      loads held by the store-set predictor (each time a load waits
                             for the address of the store its set names)
48     EV_STORE_DRAIN_STALL  cycles a committed store is presented to the data cache's store
                             port and not taken
49     EV_MSHR_FULL_LOAD     demand load misses refused because every MSHR is busy
50     EV_MSHR_FULL_STORE    store-port misses refused because every MSHR is busy
51     EV_DC_PREFETCH        data-cache prefetches that allocated an MSHR
52     EV_DC_PREFETCH_HIT    demand accesses that reached a prefetched line (once per line)
53     EV_BUS_ERROR          bus errors: precise access faults of loads, AMO, LR, SC and
                             device accesses (LSU), failed page-walk reads (data cache), and
                             every error on the bus-error interface (bus interface unit)
54     EV_TD_DISPATCHED      dispatch slots used: instructions renamed into the ROB
                             (top-down accounting, above)
55     EV_TD_RECOVERY        empty dispatch slots from a kill or flush until rename holds an
                             instruction of the new path
56     EV_TD_FRONTEND        empty dispatch slots while rename took all it held and was
                             ready for more (slots the back end could have taken)
57     EV_TD_MEMORY          empty dispatch slots while the back end could not take them
                             (rename held instructions or was not ready) and the ROB head
                             waits on a load or store, or the LQ or SQ is full
58     EV_TD_CORE            empty dispatch slots while the back end could not take them,
                             otherwise
59     EV_TD_DISP_RECOVERY   EV_TD_DISPATCHED + EV_TD_RECOVERY
=====  ====================  ==============================================================
