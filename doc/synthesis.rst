=========================
Synthesis and timing
=========================

``make synth CONFIG=vision-host|bringup-min`` synthesizes one configuration on ASAP7 with the
stock OpenROAD-flow-scripts synthesis and times its netlist with OpenSTA at the slow and the
fast corner. ``FLOW_HOME`` must point at the flow (``flow/`` of OpenROAD-flow-scripts, with
its asap7 platform); the work tree is ``build/syn``. The target fails when the flow fails,
when a section or figure of the timing report is missing or cannot be parsed, and on the
checks of the crossings, the AXI outputs and the reset inputs below; negative slack does not
make it fail, it is printed and listed below.

Flow
====

``syn/config.mk`` is the flow's design configuration for both configurations (the project
Makefile passes the configuration and the repository path):

* Sources: the configuration's file list with ``rtl/common/common.f`` replaced by
  ``rtl/common/asap7/common_asap7.f``, so that the RAM wrappers and the clock gate are the
  ASAP7 mappings; bringup-min adds the define ``WH_CONFIG_BRINGUP_MIN``.
* Front end ``slang`` (``SYNTH_HDL_FRONTEND``); the flow's ABC speed script
  (``ABC_AREA = 0``), the only ABC call (``SYNTH_ARGS = -noabc``), no adder map file; the
  target period for ABC is the core clock's (``clk_period`` in the SDC).
* Hierarchy kept (``SYNTH_HIERARCHICAL = 1``): modules above the platform's minimum size
  (1,000 NAND2 equivalents) stay modules, so ABC maps each of them on its own; smaller ones are
  flattened into their parent.
* The 18 memory macros of the platform (fakeram7, fakeram, fakeregfile) are given as
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``; the front end treats them as black boxes. The
  macros have one characterization, used at both corners.
* ``CORNERS = WC BC``: slow corner (SS, 0.63 V, 100 C) and fast corner (FF, 0.77 V, 25 C),
  each with the standard cells of that corner and the macros.

yosys-slang drives an output port that a module never assigns (a modport output of an
interface the module uses only in part) with a buffer whose input is x. Where the parent also
drives that net, the net has two drivers; the flow's hierarchy check at the start of synthesis
stops on the constant one, and a driver from a flop would be overridden by the x. The hook
``syn/canonicalize.tcl`` (the flow's ``SYNTH_CANONICALIZE_TCL``, run once after the front end)
finds such instances with ``syn/xbuf.py`` in the design as read, deletes their x buffers and
flattens the instance into its parent; nothing else is flattened. In both configurations this
is the data cache's write-back buffer, which uses the write channel of the memory interface
and leaves the read channel (``ar_*``, driven by the data cache itself) unassigned; it becomes
part of ``wh_dcache``. An x buffer whose net has no other driver is left alone (the flow ties
it to 0), for example two bits of the ROB entry written by rename.

``syn/sta.tcl`` runs inside the flow (its ``run`` target), loads the netlist
``1_2_yosys.v`` with the flow's own ``load_design`` (both corners, the macros, the SDC) and
adds no constraint or exception of its own, so synthesis times what layout and the SoC
time. It writes ``wh_sta.rpt`` in the flow's report directory (``build/syn/reports/asap7/
wh_core_<configuration>/base/``). ``syn/check_reports.py`` reads it, prints the summary and
one plain line for the configuration, ``make synth <configuration>: timing MET`` or ``timing
NOT MET``, followed by each clock (and the crossings' max delay) with its worst setup and
hold slack where negative. The report has these sections:

* ``slack``: per corner, for setup (``max``) and hold (``min``), per path group (``core_clk``,
  ``sys_clk``, ``jtag_tck``, and ``path_delay`` for every path between two clocks), the worst
  slack, the total negative slack and the number of endpoints, from one path per endpoint;
* ``port paths``: the same figures, per corner and setup or hold, for the paths from the
  input ports grouped by the clock of their input delay (``in``) and for the paths to the
  output ports grouped by the clock of their output delay (``out``); the check fails when a
  group of the three clocks is missing;
* ``reset inputs``: for ``rst_i``, ``sys_rst_i`` and ``jtag_trst_ni``, the endpoints the port
  reaches, counted as asynchronous pins of reset synchronizers (``sync_pins``, the SDC's
  exception) and others, the endpoints timed from the port (setup and hold, slow corner) and
  the synchronizer instances; the check fails when a port reaches no synchronizer or when
  the endpoints timed from it are not exactly the others;
* ``worst paths``: per corner the ten worst setup paths with slack, group, start and end unit,
  number of cells on the path, start and end point;
* ``clock crossings``: per corner and ordered pair of clocks (core, system, JTAG), every
  endpoint that OpenSTA times from one clock to the other, counted by class: ``sync`` (the
  endpoint is a synchronizer register, ``sync_q`` of ``wh_sync`` or ``wh_rst_sync``),
  ``fifo`` (the path starts at the storage of an asynchronous FIFO, ``data_q`` of a
  ``wh_async_fifo`` instance, whose instance names all end in ``fifo``) and ``other``; each
  ``other`` path is listed as ``unsynchronized`` with its start and end point. The check
  fails on any ``other`` path, when a classed path is not timed in OpenSTA's max-delay group
  (``path delay``), when a direction between the core clock and the system or JTAG clock is
  missing, and when no path crosses between the core and system clocks (the bus interface's
  FIFOs always do);
* ``axi outputs``: per ``axi_*`` output port the number of paths that reach it, the number of
  them that do not start at a register clocked by ``sys_clk``, and the largest number of
  cells on them; the check fails when any path does not start at such a register (the
  integration document: every AXI output leaves from a register in the ``sys_clk_i``
  domain). A port with no path is driven by a constant;
* ``units``: per unit (the instances ``u_*`` of ``wh_core``; ``wh_core`` for cells of the top
  level) cell area, cell count, flip-flops and macros, and the total;
* ``macros``: every macro instance with its unit; ``blocks``: area, cells and flops of the
  instances one level below each unit, of at least 500 um2.

The crossing and AXI-output checks were tried on a small hand-written ASAP7 netlist with one
path of each kind (a synchronizer, a FIFO storage read, an unsynchronized flop, an AXI output
through an inverter from a core-clock flop, a constant output): the report listed the two
unsynchronized paths and the check failed on them and on the AXI output. The port-path and
reset-input sections were tried on such a netlist with the reset synchronizers of the core:
without the SDC's reset exception the check failed on each reset input (its synchronizer
pins timed). All of them ran on the netlist of section "Timing of these constraints" and
passed there.

Constraints
===========

``syn/wh_core.sdc`` (times in ps):

* ``core_clk`` on ``clk_i``, 2,500 ps (400 MHz); ``sys_clk`` on ``sys_clk_i``, 4,000 ps
  (250 MHz), both from the requirements; ``jtag_tck`` on ``jtag_tck_i``, 20,000 ps (50 MHz).
* Port delays on every port: the AXI ports (``axi_*``), ``sys_rst_i`` and ``time_i`` (the
  platform time, in the ``sys_clk_i`` domain by the integration document, "Interrupts, time
  and debug") against ``sys_clk``, the JTAG ports against ``jtag_tck``, every other port
  (``rst_i``, the static hart configuration, interrupts, debug request, trace and status
  outputs) against ``core_clk``. Setup budget: input and output delay ``-max`` one fifth of
  the port's clock period. Hold budget: input delay ``-min`` 0 (an input may change at the
  launching edge), output delay ``-min`` -70 ps (the receiving flop's hold time, the largest
  hold constraint of the platform's rising-edge flops over the library's slew range at either
  corner: 69.2 ps for DFFHQNx1 at the slow corner, 33.8 ps at the fast one; no wiring delay
  counted). Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs drive 3.898 fF, the
  platform's ``ABC_DRIVER_CELL`` and ``ABC_LOAD_IN_FF``. The port lists are built with
  ``foreach`` over ``all_inputs -no_clocks`` and ``all_outputs``.
* Reset inputs: ``set_false_path -from`` ``rst_i``, ``sys_rst_i`` and ``jtag_trst_ni``
  ``-to`` the asynchronous pins of the synchronizer registers (``all_registers -async_pins``
  named ``sync_q``). Reason: each port reaches the asynchronous set of reset synchronizers
  (``wh_rst_sync``: ``rst_i`` two flops, ``sys_rst_i`` two, ``jtag_trst_ni`` four in the
  debug transport, two of them in the core clock domain; besides, from commit c8e3974 on,
  ``jtag_trst_ni`` the asynchronous clear of the TAP's TDO register, two paths that stay
  timed); the assertion is
  asynchronous and the synchronizer retimes the release, so recovery and removal from the
  port are not needed. Any other path from these ports stays timed.
* Clock crossings: the clocks are not declared as clock groups, since OpenSTA would then cut
  every path between them and ignore any bound. ``set_max_delay 2500 -ignore_clock_latency``
  bounds, for each ordered pair of the core clock and the system or JTAG clock, only the paths
  the common cells are built for: from the launching clock to the synchronizer registers
  (``sync_q``: the asynchronous FIFOs' Gray pointers, the reset and level synchronizers, among
  them the asynchronous set of the debug transport's ``wh_rst_sync`` driven by a register of
  the other clock), and from the asynchronous FIFOs' storage registers (``data_q`` in an
  instance named ``*fifo``) to the reading clock. The bound applies to every path from the
  launching clock into those registers, paths of the same clock included (tighter than the
  system and JTAG clocks' periods). One period of the faster clock keeps the skew between
  pointer bits below one pointer step, and a storage word is read only after the pointer that
  covers it has passed two synchronizer stages. The bound does not depend on the phase between
  the clocks, hence clock latency is left out of it. Any other path between the clocks keeps
  the clocks' own setup relation, so a crossing without a synchronizer is not covered by the
  bound; the report lists it and the check fails. A hold false path each way (removal
  included): there is no fixed phase between the clocks, so a hold check between them has no
  meaning.

Timing of these constraints
---------------------------

Measured on the netlist of ``make synth CONFIG=bringup-min`` at commit 31e5dd5: the timing
step of that run (the SDC of that commit, whose port delays had no ``-min``, drive or load,
and its timing script, which cut every path from the three reset ports) is the first column;
the flow's ``run`` of ``syn/sta.tcl`` on the same netlist with that SDC and no cut (what
layout and the SoC time with it) the second; the same with these constraints the third.
Slack in ps, worst (total negative), one path per endpoint; "-" where the report had no such
section.

.. list-table::
   :header-rows: 1

   * - Figure
     - SDC and cut of 31e5dd5
     - SDC of 31e5dd5 alone
     - these constraints
   * - core_clk setup, slow
     - -123.6 (-296.5)
     - -123.6 (-296.5)
     - -123.6 (-296.5)
   * - core_clk hold, fast / slow
     - -2.0 (-89.4) / +47.8
     - -2.0 (-89.4) / +47.8
     - -23.1 (-16,220.6) / +12.2
   * - sys_clk setup, slow
     - +2,010.8
     - +1,690.6
     - +2,010.8
   * - sys_clk hold, fast / slow
     - +30.8 / +67.2
     - +30.8 / +67.2
     - -22.8 (-6,079.7) / +20.7
   * - jtag_tck setup, slow
     - +2,198.6
     - -1,487.5 (-2,975.1)
     - +2,198.6
   * - jtag_tck hold, fast / slow
     - +30.8 / +67.2
     - +30.8 / +67.2
     - +13.0 / +25.7
   * - crossings (``path_delay``), slow / fast
     - +1,224.2 / +1,937.7
     - -1,487.5 (-2,975.1) / -1,493.0
     - +1,175.5 / +1,919.1
   * - input ports hold, fast: core, system, JTAG
     - \-
     - +490.3, +790.3, +3,974.2
     - +5.7, +10.5, +13.0
   * - output ports hold, fast: core, system
     - \-
     - +543.2, +843.7
     - -23.1 (-16,131.2), -22.8 (-6,079.7)
   * - output ports hold, slow: core, system
     - \-
     - +587.8, +888.6
     - +25.4, +26.1
   * - endpoints timed from rst_i, sys_rst_i, jtag_trst_ni
     - \-
     - 2, 2, 4
     - 0, 0, 0

With the SDC of 31e5dd5 alone, ``jtag_trst_ni`` fails the 2,500 ps bound into the
asynchronous set of the debug transport's synchronizers in both domains (its input delay is
4,000 ps); ``sys_rst_i`` (+1,690.6 ps) and ``rst_i`` reach their synchronizers under the same
bound. With these constraints no path from the three ports is timed, and each reaches no
endpoint but its synchronizers' asynchronous pins (``rst_i`` 2, ``sys_rst_i`` 2,
``jtag_trst_ni`` 4; ``reset inputs`` section). Setup is unchanged but for the crossings' worst
path (the hart reset, an unbuffered 167-load net before placement, into the bus interface's
reset-level synchronizer), 48.7 ps slower with the port drivers and loads.

bringup-min at commit c8e3974
-----------------------------

``make synth CONFIG=bringup-min`` of commit c8e3974 (these constraints; the RTL with the load
path cut of the load-store unit and the data cache, the AXI-side in-flight table of the bus
interface, the debug transport's reset rules and the registered hart reset), 25 minutes of
synthesis and 7 of STA on the machine shared with other builds:

* core_clk setup at the slow corner +38.2 ps, TNS 0 over 57,417 endpoints: met. Worst path:
  the ROB's registered ``flush_o.flush_all`` into the fetch target queue's ``if_pc_o`` (49
  levels). The former failing family (the load-store unit's ``wb_preg_o`` into the data cache's
  bank-conflict and early-nack registers and tag RAM enable) has positive slack: the bank
  conflict is compared a cycle later from the pipes' address registers, and the base-bypass
  register compare is made as a load enters X (the load-store unit and data cache pages).
* Hold at the fast corner: core_clk -23.1 ps (TNS -16,240.9 ps; output ports -16,151.5 ps over
  718, the rest -89.4 ps), sys_clk -22.8 ps (AXI outputs, TNS -6,052.0 ps), jtag_tck +13.1 ps;
  input ports +5.7 (core), +10.4 (system), +13.1 ps (JTAG). At the slow corner every hold check
  passes (core_clk +12.2 ps).
* sys_clk setup +1,982.0 ps, jtag_tck +2,264.7 ps, crossings (``path_delay``) +1,487.4 ps at
  the slow corner; no unsynchronized crossing.
* Reset inputs: ``rst_i`` reaches 2 synchronizer pins, ``sys_rst_i`` 2, ``jtag_trst_ni`` 4 and
  2 other endpoints (the TAP's TDO register's asynchronous clear), which are timed.
* 575,880 cells, 57,069 flops, 47 macros.

The report check prints "timing NOT MET" for the fast-corner hold of the output ports and of
the flop-to-flop paths; layout's hold repair is not run (``make pnr`` does not exist).

Hold at the fast corner fails on 985 of the 990 timed output ports, by up to 23.1 ps: the
worst leave a flop directly (``DFFHQx4``, 46.9 ps from the clock edge into the 3.898 fF load)
against the 70 ps hold budget; the two TDO outputs, launched on the falling edge, pass.
Synthesis inserts no hold buffer; the layout flow's hold repair has to. The 53 other failing
endpoints at the fast corner (core clock, worst -2.0 ps, TNS -89.4 ps) are those of the first
column, with the same worst and total slack. Every input port meets hold at both corners.
The check's line: ``make synth bringup-min: timing NOT MET; core_clk (2500 ps) NOT met: setup
WNS -123.6 ps at WC, hold WNS -23.1 ps at BC; sys_clk (4000 ps) NOT met: hold WNS -22.8 ps at
BC; jtag_tck (20000 ps) met; clock crossings met``.

Arrays and memory macros
========================

Every RAM of the design sits behind the wrappers ``wh_ram_1p`` (one port: one read or one
write a cycle) and ``wh_ram_2p`` (1R1W: one read and one write a cycle). Simulation uses the
behavioural wrappers in ``rtl/common/``; synthesis uses the ASAP7 mapping in
``rtl/common/asap7/``, which chooses at elaboration, from the array's width, depth and port
kind alone, between flip-flops and a tiling of one of the platform's macros
(``wh_asap7_pkg::best_macro``). Both have the same ports and timing: read data in the cycle
after the read, held until the next read.

Macros of the platform
----------------------

.. list-table:: ASAP7 memory macros (words x bits), area from the platform's library
   :header-rows: 1

   * - Kind
     - Macros
   * - one port, no write mask (``fakeram7_*``, ``fakeram_*``)
     - 128x64 (344 um2), 2048x39, 256x256, 256x32, 256x34, 64x21 (56), 64x25 (67),
       64x256 (1,517), 64x28 (75), 256x128 (1,376), 256x64 (688), 32x46 (62), 512x8 (172),
       64x20 (54), 64x22 (59)
   * - 1R1W, bit write mask (``fakeregfile_*``)
     - 128x64 (275 um2), 32x46 (82), 64x64 (229)

Every macro's read data leave it 218 ps after the clock edge (slow corner, the library's
single characterization), and its inputs set up 50 ps before the edge. Logic after a macro
read therefore has about 200 ps less than after a flop: the wrapper adds the row select of a
tiling of several rows and the hold multiplexer (below), about four levels. A flop array of
the same shape costs about 0.72 um2 a bit (a 64 x 64 flop bank took 2,960 um2 at bringup-min)
against 0.06 um2 a bit for fakeregfile_64x64.

Mapping rules
-------------

1. Candidates. A one-port array may use every one-port macro and, with one address on both
   ports, every 1R1W macro; a 1R1W array only the 1R1W macros. The one-port macros come
   first: a tie goes to them.
2. Tiling. Columns of macros side by side cover the width (the last one padded), rows of
   macros cover the depth; the upper address bits select the row. Cost of a tiling: the bits
   it allocates plus 4,096 bits for each macro; the cheapest wins, the fewer macros on a tie.
3. Arrays over 4,096 bits always map (the flow refuses a larger flop array): the cheapest
   tiling, whatever its use of the allocated bits.
4. Arrays of 4,096 bits and less map when a tiling uses at least 60 % of the bits it
   allocates (the cheapest such tiling); otherwise they stay in flip-flops. In practice:
   a depth of 32 (fakeram_32x46, fakeregfile_32x46) or 64 (fakeram_64x20/22,
   fakeram7_64x21/25/28, fakeregfile_64x64), a width that fills 60 % of a whole number of
   macro columns, and at least 768 bits (60 % of fakeram_64x20).
5. The wrapper keeps a hold register of the array's width after the macros (a macro changes
   its output on a write and leaves it undefined while disabled), so every mapped array has
   the behavioural wrapper's read-hold semantics.
6. No write mask is offered: the wrappers write whole words. A field that must be updated
   alone (a 2-bit counter in a wide word) stays a narrow array, which no macro fits.

Choosing a shape: keep a bank's depth at 32, 64, 128 or 256 words and its width at (or just
below) a multiple of 46, 64, 22/25/28, 128 or 256 bits; a one-port array has more shapes to
choose from than a 1R1W one. Arrays of fewer than 768 bits, and arrays of 2-bit or
8-bit fields, stay in flip-flops.

Arrays of both configurations
-----------------------------

Per array: how many instances, words x bits of one instance, ports, and the macro tiling of
one instance (columns x rows). The shapes were read from the elaborated design
(Yosys ``read_slang`` of each configuration); the mapping is that of the rules above.

.. list-table:: vision-host
   :header-rows: 1

   * - Array (unit)
     - Instances x shape
     - Ports
     - Maps to
     - Macros
   * - data-cache data banks (``u_dcache``)
     - 8 x 512 x 64
     - 1
     - fakeram_256x64, 1 x 2
     - 16
   * - data-cache tags, one row of all ways (``u_dcache``, both load pipes and the store path)
     - 3 x 64 x 224
     - 1
     - fakeram7_64x256, 1 x 1 (88 %)
     - 3
   * - instruction-cache data (``u_icache``)
     - 16 x 128 x 128
     - 1
     - fakeram7_128x64, 2 x 1
     - 32
   * - instruction-cache tags (``u_icache``)
     - 4 x 128 x 27
     - 1
     - fakeram7_64x28, 1 x 2 (96 %)
     - 8
   * - BTB ways (``u_fetch``)
     - 4 x 128 x 72
     - 1R1W
     - fakeregfile_128x64, 2 x 1 (56 %)
     - 8
   * - direction counters (``u_fetch``, prediction and training copies)
     - 16 x 512 x 2
     - 1R1W
     - flip-flops (no 2-bit macro)
     - 0
   * - MOP pointer table (``u_decode``)
     - 2 x 256 x 42
     - 1R1W
     - fakeregfile_128x64, 1 x 2 (66 %)
     - 4
   * - L2 TLB ways (``u_mmu``)
     - 4 x 256 x 85
     - 1
     - fakeram_256x128, 1 x 1 (66 %)
     - 4
   * - ROB banks (``u_rob``)
     - 4 x 32 x 150
     - 1R1W
     - fakeregfile_32x46, 4 x 1 (82 %)
     - 16
   * - store-set table (``u_lsu``)
     - 4 x 1024 x 6
     - 1R1W
     - fakeregfile_128x64, 1 x 8 (9 %)
     - 32

.. list-table:: bringup-min
   :header-rows: 1

   * - Array (unit)
     - Instances x shape
     - Ports
     - Maps to
     - Macros
   * - data-cache data banks (``u_dcache``)
     - 8 x 64 x 64
     - 1
     - fakeregfile_64x64 with one address, 1 x 1
     - 8
   * - data-cache tags (``u_dcache``)
     - 3 x 32 x 58
     - 1
     - fakeram_32x46, 2 x 1 (63 %)
     - 6
   * - instruction-cache data (``u_icache``)
     - 8 x 32 x 128
     - 1
     - fakeram_32x46, 3 x 1 (93 %)
     - 24
   * - instruction-cache tags (``u_icache``)
     - 2 x 32 x 29
     - 1
     - fakeram_32x46, 1 x 1 (63 %)
     - 2
   * - BTB ways (``u_fetch``)
     - 2 x 32 x 74
     - 1R1W
     - fakeregfile_32x46, 2 x 1 (80 %)
     - 4
   * - direction counters (``u_fetch``)
     - 16 x 64 x 2
     - 1R1W
     - flip-flops
     - 0
   * - MOP pointer table (``u_decode``)
     - 2 x 32 x 42
     - 1R1W
     - fakeregfile_32x46, 1 x 1 (91 %)
     - 2
   * - L2 TLB ways (``u_mmu``)
     - 4 x 8 x 85
     - 1
     - flip-flops (8 of 32 words)
     - 0
   * - ROB banks (``u_rob``)
     - 2 x 12 x 143
     - 1R1W
     - flip-flops (12 of 32 words)
     - 0
   * - store-set table (``u_lsu``)
     - 2 x 64 x 4
     - 1R1W
     - flip-flops
     - 0

How the mapping was checked: Yosys (``read_slang``) elaborated each configuration with the
ASAP7 file list as ``syn/config.mk`` builds it and the macro models of
``rtl/common/asap7/models/``, and listed every memory left after ``memory_collect`` with its
hierarchy; the tables above are that list. The data cache was also elaborated alone (in a
wrapper that only instantiates its interfaces, with the macros read from the platform's
libraries as black boxes): bringup-min 8 fakeregfile_64x64 and 6 fakeram_32x46, vision-host
16 fakeram_256x64 and 3 fakeram7_64x256, and no inferred memory left in either. No synthesis
or timing run was made with this mapping; the results below predate it.

Not behind the wrappers, and so flip-flops in both configurations: the L1 instruction and
data TLBs (fully associative, every entry compared in one cycle), the L2 TLB's valid and
global bits (cleared at once by SFENCE.VMA), the register file and the scheduler's issue
queue and payload (many ports), the fetch target queue (four combinational reads) and the
small FIFOs. Shapes that would map with a small change: the vision-host BTB at 64 bits a way
(one fakeregfile_128x64 instead of two at 56 %), and the store-set table packed into 64-bit
words (one read gives ten or more entries) instead of 6-bit ones.

Results
=======

Figures from ``make synth`` runs on this machine (shared with other builds). The runs are
listed in order below, each on the RTL of its time; the latest of each configuration is
summarized first.

.. list-table:: Latest ``make synth`` run of each configuration (before placement)
   :header-rows: 1

   * - Figure
     - bringup-min (fourth run)
     - vision-host (second run)
   * - core_clk 400 MHz setup WNS, slow corner
     - -150.3 ps: not met
     - -2,717.4 ps: not met
   * - core_clk setup TNS (endpoints)
     - -458.3 ps (55,426)
     - -30,508,099 ps (158,127)
   * - core_clk hold WNS
     - +47.8 ps slow, -2.0 ps fast (TNS -89.4 ps)
     - +67.2 ps slow, +7.4 ps fast
   * - sys_clk 250 MHz setup WNS, slow corner
     - +2,029.9 ps
     - +2,820.5 ps
   * - clock crossings (max delay), slow corner
     - +1,152.7 ps
     - +762.3 ps
   * - area / cells / flops / macros
     - 76,397.6 um2 / 569,946 / 55,883 / 27
     - 251,175 um2 / 1,677,572 / 152,534 / 115
   * - worst path
     - the registered branch kill mask (``u_exec``) to an event register of ``u_hpm``, 55
       levels
     - the ROB head pointer to the CSR file's interrupt state, 100 levels
   * - wall clock (shared machine)
     - 54 min synthesis, 7 min timing
     - 203 min

vision-host has not been synthesized on the RTL of the third and fourth runs (the commit
paths cut, the stage map): its figures are those of an older RTL, whose worst paths the
later changes removed at bringup-min. Neither configuration meets 400 MHz at the slow corner
before placement; no layout has been run (there is no ``make pnr`` target yet).

bringup-min
-----------

``make synth CONFIG=bringup-min`` ran from a clean work tree in 1 h 28 min wall clock, of
which the flow's synthesis took 1 h 15 min and the timing report (an earlier, shorter form of
``syn/sta.tcl``) 8 min; the machine's load average was 14 to 17 on 8 cores, so the run got
59 % of one core: 3,133 s of CPU time in all, 2,673 s in synthesis. Peak memory: 1.75 GB in
Yosys, 4.9 GB in OpenSTA. The timing report of the present ``syn/sta.tcl`` was then made on
the same netlist by the flow's ``run`` step alone (9.6 min, 5.4 GB), and once more by
``make synth CONFIG=bringup-min`` with the synthesis up to date (11.8 min, the same report);
its check passed. The
design does not meet 400 MHz at the slow corner. (These runs let OpenROAD use the flow's
default of one thread per processor; ``make synth`` now passes ``SYN_CORES``, 2 by default.)

.. list-table:: Slack by corner and path group (ps), one path per endpoint
   :header-rows: 1

   * - Corner
     - Group
     - Setup WNS
     - Setup TNS
     - Hold WNS
     - Endpoints
   * - slow
     - core_clk
     - -2,055.6
     - -9,902,262.7
     - 95.4
     - 123,529
   * - slow
     - sys_clk
     - 2,785.7
     - 0
     - 100.2
     - 1,409
   * - slow
     - path_delay (crossings)
     - 1,461.6
     - 0
     - not checked
     - 459
   * - fast
     - core_clk
     - 88.7
     - 0
     - 47.2
     - 123,529
   * - fast
     - sys_clk
     - 3,006.9
     - 0
     - 48.9
     - 1,409
   * - fast
     - path_delay (crossings)
     - 1,588.2
     - 0
     - not checked
     - 459

Clock crossings: OpenSTA times 283 endpoints from ``core_clk`` to ``sys_clk`` (worst
``axi_ar_cache_o[1]``, the AXI address channel read combinationally from the FIFO storage)
and 176 from ``sys_clk`` to ``core_clk`` (worst the write-response FIFO into
``u_biu/i_write``), all in the ``path delay`` group against the 2,500 ps bound, with 1,461.6
and 1,986.9 ps of slack at the slow corner.

Worst paths at the slow corner. The ten worst all start at ``irq_m_soft_i`` and end in the
performance counters (``u_hpm/counter_q``), 85 cells, -2,055.6 ps. The ten worst from a flop
all start at the ROB's head pointer (``u_rob.i_core/head_q``) and end in the same counters,
86 cells, -1,732.6 ps. Worst path of each pair of units among the failing endpoints (the
count is the number of failing endpoints of the pair):

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
     - Cells
     - Failing
     - End point
   * - irq_m_soft_i
     - u_hpm
     - -2,055.6
     - 85
     - 512
     - counter_q
   * - irq_m_soft_i
     - u_dcache
     - -1,573.9
     - 74
     - 3,925
     - load-pipe tag RAM read data
   * - irq_m_soft_i
     - u_fetch
     - -1,563.6
     - 71
     - 3,570
     - FTQ pointer
   * - irq_m_soft_i
     - u_icache
     - -1,546.9
     - 70
     - 227
     - request address
   * - irq_m_soft_i
     - u_mmu
     - -1,385.1
     - 67
     - 216
     - walker result
   * - irq_m_soft_i
     - u_exec
     - -939.9
     - 60
     - 1,136
     - multiplier stage 2
   * - irq_m_soft_i
     - u_lsu
     - -906.2
     - 62
     - 1,096
     - load-queue state
   * - irq_m_soft_i
     - u_decode
     - -786.2
     - 59
     - 887
     - MOP table read data
   * - irq_m_soft_i
     - u_rob
     - -328.9
     - 45
     - 76
     - head trap value
   * - irq_m_soft_i
     - u_sched
     - -200.5
     - 43
     - 26
     - source ready bits
   * - u_rob head_q
     - u_hpm
     - -1,732.6
     - 86
     - 512
     - counter_q
   * - u_rob head_q
     - u_dcache
     - -1,250.9
     - 75
     - 3,925
     - load-pipe tag RAM read data
   * - u_rob head_q
     - u_fetch
     - -1,240.6
     - 72
     - 1,033
     - FTQ pointer
   * - u_rob head_q
     - u_icache
     - -1,223.9
     - 71
     - 147
     - request address
   * - u_rob head_q
     - u_mmu
     - -1,062.1
     - 68
     - 214
     - walker result
   * - u_rob head_q
     - u_exec
     - -616.9
     - 61
     - 507
     - multiplier stage 2
   * - u_rob head_q
     - u_lsu
     - -583.2
     - 63
     - 580
     - load-queue state
   * - u_rob bank bypass
     - u_decode
     - -493.2
     - 60
     - 386
     - MOP table read data
   * - u_rob head_q
     - u_rob
     - -5.9
     - 46
     - 66
     - head trap value

Every failing flop-to-flop path starts in the ROB: the commit decision of a cycle (head
entries, interrupt and exception check, trap entry) reaches the flush and redirect inputs of
every unit and the retirement events of the counters in the same cycle. No other unit has a
failing endpoint whose worst path starts inside it; paths inside the other units that end at
the same endpoints may fail as well, and will show once the paths above are cut.

.. list-table:: Area, cells, flops and macros per unit (``make synth``, bringup-min)
   :header-rows: 1

   * - Unit
     - Area (um2)
     - Cells
     - Flops
     - Macros
   * - u_biu
     - 2,382.5
     - 17,344
     - 3,104
     - 0
   * - u_dcache
     - 31,182.9
     - 217,377
     - 41,968
     - 0
   * - u_decode
     - 3,862.8
     - 28,923
     - 4,394
     - 0
   * - u_exec
     - 20,378.4
     - 179,666
     - 7,631
     - 0
   * - u_fetch
     - 9,187.4
     - 70,853
     - 10,334
     - 0
   * - u_hpm
     - 1,006.2
     - 8,271
     - 696
     - 0
   * - u_icache
     - 26,907.2
     - 189,893
     - 36,565
     - 0
   * - u_lsu
     - 3,795.6
     - 30,475
     - 3,392
     - 0
   * - u_mmu
     - 3,770.3
     - 25,254
     - 4,473
     - 0
   * - u_rename
     - 2,658.1
     - 22,967
     - 1,649
     - 0
   * - u_rob
     - 4,732.6
     - 34,264
     - 5,768
     - 0
   * - u_sched
     - 4,290.3
     - 28,974
     - 4,115
     - 0
   * - wh_core (top level)
     - 455.3
     - 3,603
     - 0
     - 0
   * - total
     - 114,609.7
     - 857,864
     - 124,089
     - 0

Flop arrays: the register file ``u_exec/i_prf`` (48 x 64 bits, 15 read and 6 write ports)
takes 9,942.6 um2, 95,970 cells and 3,072 flops, half of the execute block; the scheduler's
payload ``u_sched/i_payload`` 3,358.4 um2, 22,072 cells and 3,520 flops.

No array maps to a macro at bringup-min: every array behind the RAM wrappers holds at most
4,096 bits, the limit up to which the wrappers use flops. They are, in bits: instruction-cache
data 8 x 32 x 128 (4,096 each), data-cache data 8 x 64 x 64 (4,096), data-cache tags
3 x 32 x 58, BTB 2 x 32 x 74, ROB 2 x 12 x 141, MOP table 2 x 32 x 42, L2 TLB 4 x 8 x 75,
instruction-cache tags 2 x 32 x 29, direction counters 8 x 64 x 2. The wrapper arrays take
about 62,000 um2 and 530,000 cells, more than half of the core: the two L1 data arrays alone
are 8 x 3,060 um2 (instruction cache) and 8 x 2,960 um2 (data cache). They are also where
most of the synthesis time goes, so the run misses the goal of well under an hour even in CPU
time (52 min of CPU for the whole target).

vision-host
-----------

``make synth CONFIG=vision-host`` was started after bringup-min, in the background on the
same machine, and stopped unfinished after 2 h 1 min: its synthesis step was in ABC, at module
158 of 181 (the register file), with the rename, ROB and scheduler modules (the issue queue
the largest of all) still to come. There are therefore no timing, area or cell figures
for vision-host yet. What did finish is the flow's front end and canonicalization
(1 min, 0.43 GB), which fixes the macro mapping: 83 macros.

.. list-table:: vision-host arrays on macros (from the flow's front end)
   :header-rows: 1

   * - Array (words x bits)
     - Macro
     - Macros
   * - instruction-cache data, 16 x 128 x 128
     - fakeram7_128x64, 2 columns
     - 32
   * - data-cache data, 8 x 512 x 64
     - fakeram_256x64, 2 rows
     - 16
   * - data-cache tags, 3 x 64 x 224
     - fakeram7_64x256
     - 3
   * - L2 TLB, 4 x 256 x 70
     - fakeram_256x128
     - 4
   * - MOP table, 2 x 256 x 42
     - fakeregfile_128x64, 2 rows
     - 4
   * - BTB, 4 x 128 x 72
     - fakeregfile_128x64, 2 columns
     - 8
   * - ROB, 4 x 32 x 146
     - fakeregfile_32x46, 4 columns
     - 16

Not on macros at vision-host: the instruction-cache tags (4 x 128 x 27 = 3,456 bits each) and
the direction counters (8 banks of 512 x 2 = 1,024 bits) are behind the wrappers but at most
4,096 bits; the register file (128 x 64; 15 reads and 6 writes a cycle in the RTL
synthesized here, 11 reads since the trace and SFENCE.VMA ports were freed), the scheduler's
payload (22,464 bits, 4 writes and 8 reads) and the L2 TLB's valid and global bits (cleared
all at once by sfence.vma) are flop arrays in their units, because no macro of the platform
has their ports or a flash clear.

Second run, on the RTL with the synchronized interrupt inputs
-------------------------------------------------------------

``make synth CONFIG=bringup-min SYN_CORES=1`` ran again on the RTL with the interrupt inputs
synchronized in the CSR file and the landed memory-ordering, privilege, MMU, front-end and
counter changes (before the debug unit, the trace port, the top-down counters, split store
issue and the store-path changes that landed with them): 95 min wall clock on a machine shared
with eight other builds (72 min in synthesis). Slow corner: core_clk setup WNS -2,030.2 ps,
TNS -10,016,574 ps over 127,989 endpoints; hold +67.2 ps; sys_clk setup +2,820.5 ps; the
clock crossings (1,748 endpoints under the max delay) +660.7 ps. Fast corner: core_clk setup
+307.8 ps, hold +30.8 ps. Area 123,034 um2, 930,288 cells, 129,461 flops, no macros. The
interrupt inputs are gone from the worst paths; every one of the ten worst (85 to 91 levels)
now starts at the ROB's commit-slot bypass register (``u_rob/i_core/gen_bank[1].byp_q``) or
head pointer and ends in the CSR file's interrupt-pending and overflow state, the hpm
counters, the MOP table, the data cache's prefetcher, the FTQ, the I-cache and the walkers:
the commit-to-flush and counter items below are the ones left.

vision-host, on the same RTL
----------------------------

``make synth CONFIG=vision-host SYN_CORES=1`` first stopped at the flow's check that no
inferred memory exceeds ``SYNTH_MEMORY_MAX_BITS`` (4,096): the FTQ's entry fields are 64 x
158 and 64 x 97 bit flop arrays with four combinational reads. With the limit raised to
10,240 for them (``syn/config.mk``) the run finished in 203 min wall clock on the shared
machine (3 h in synthesis, 4.5 GB peak). Slow corner: core_clk setup WNS -2,717.4 ps, TNS
-30,508,099 ps over 158,127 endpoints; hold +67.2 ps; sys_clk +2,820.5 ps; crossings +762.3
ps over 1,748 endpoints. Fast corner: setup +51.4 ps, hold +7.4 ps. Area 251,175 um2,
1,677,572 cells, 152,534 flops, 115 macros. Register file 28,849 um2 (273,432 cells, 8,192
flops), scheduler payload 28,373 um2. Worst paths: ROB head pointer (``u_rob.i_core/head_q``)
to the CSR file's interrupt state and overflow flag (100 levels), the hpm counters, the
walkers, the MOP table, the FTQ (24,263 failing endpoints), the I-cache, the data cache's
prefetcher, the store queue, the multiplier and the scheduler's wakeup outputs (25,969);
the worst path that does not start in the ROB runs from rename to the issue queue's source
tags (-86.2 ps).

Third run, on the RTL with the commit paths cut
-----------------------------------------------

The RTL changes for the worst paths above (ROB, CSR file, performance monitor):

* The flush and the commit redirect are broadcast from flops one cycle after the commit
  decision (``doc/units/rob.rst``, "Pipeline and timing", for how the gap is closed); the
  ROB empties itself in the decision cycle.
* The head slots come straight from the RAM outputs: the commit-slot bypass register and its
  multiplexer are gone (an entry written in the cycle it was read is marked not valid for one
  cycle and read again).
* The performance monitor registers each counter's increment and adds it in the next cycle;
  reads return the register plus the pending increment.
* The interrupt registers take a CSR write one cycle after its commit, from flops, and
  present the interrupt to take (valid, cause, WFI wake-up) from flops; the interrupt's trap
  vector, adder included, is computed from those flops beside the decision.

A quick check with Yosys alone (``synth -flatten``, ABC with a generic gate set, ``ltp -noff``
on the ROB of bringup-min, not a timing figure) gave a longest path of 106 gates (from the
bypass register to the redirect output) before and 76 after (from the privilege to the
registered redirect target).

``make synth CONFIG=bringup-min SYN_CORES=1`` on this RTL (before two small later changes:
the FENCE.I pulse one cycle later and the instruction cache's next-line guard, neither on a
reported path) ran in 44 min wall clock on the shared machine (39 min of CPU time); the
report check passed. Slow corner: core_clk setup WNS -1,046.4 ps (was -2,030.2), TNS
-3,026,044 ps (was -10,016,574) over 131,970 endpoints; hold +67.2 ps; sys_clk +2,820.5 ps;
jtag_tck +5,892.6 ps; the clock crossings +1,125.3 ps (core to system) and +1,314.5 ps
(system to core) over 1,266 endpoints under the max delay. Fast corner: core_clk setup
+781.7 ps, hold +30.8 ps. The ``path_delay`` group showed -1,558.5 ps on two endpoints: the
JTAG reset port ``jtag_trst_ni`` into the asynchronous set of the debug transport's reset
synchronizer, which the SDC's reset exception covers (section "Constraints"). Area 127,664
um2, 957,710 cells, 133,535 flops, no macros (the ROB 6,162 um2, 7,146 flops).

No failing path starts in the ROB any more. Worst path of each pair of units at the slow
corner (failing endpoints of the pair):

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
     - Cells
     - Failing
     - End point
   * - u_fetch (``u_ifu/bq_head_q``)
     - u_decode
     - -1,046.4
     - 83
     - 666
     - MOP table read data
   * - u_exec (``i_branch_arb/kill_sel_q``, the branch kill)
     - u_hpm
     - -998.9
     - 76
     - 16
     - a counter's registered increment
   * - u_exec (branch kill)
     - u_dcache
     - -902.0
     - 73
     - 3,934
     - prefetcher state
   * - u_exec (branch kill)
     - u_lsu
     - -137.7
     - 56
     - 14
     - store-queue exception bit
   * - u_exec (branch kill)
     - u_mmu
     - -86.2
     - 54
     - 89
     - walker result
   * - u_rob (``flush_o.flush_all``, now a flop)
     - u_icache
     - -76.3
     - 57
     - 147
     - request address
   * - u_rob (``flush_o.flush_all``)
     - u_fetch
     - -76.2
     - 56
     - 546
     - FTQ fetch pointer
   * - u_exec (branch kill)
     - u_exec
     - -17.0
     - 52
     - 4
     - multiplier stage 2

``make synth CONFIG=bringup-min SYN_CORES=1`` once more on the RTL with those two changes and
a cut of the reset ports in ``syn/sta.tcl`` (36 min wall clock, check passed): slow corner
core_clk setup WNS -1,046.4 ps, TNS -3,026,041.8 ps over 131,971 endpoints, hold +67.2 ps; the
``path_delay`` group now +1,125.3 ps (fast corner +1,847.7 ps), the JTAG reset no longer in
it; fast corner core_clk +781.7 ps; 127,668.8 um2, 958,771 cells, 133,536 flops; the same
worst paths by unit pair as in the table above (the instruction cache's -76.4 ps).

Fourth run, on the RTL cut to the stage map
-------------------------------------------

The RTL changes (``doc/architecture.rst``, "Pipeline (vision-host)" and "Timing rules that
cross units"): the branch kill as a registered kill mask and resolve mask that every unit
applies to its operations' branch masks in one AND-OR, no ROB-identifier compare for a kill;
the commit broadcast (retirements, frees, head) from flops; the performance monitor
registering every unit's events at its input; rename in two stages; select in one age pass
per port over steered request vectors; the MOP pointer table looked up from fetch's F1 block
address; the redirect targets and the fetch request from registered state, and decode
reading the fetch buffer from flops; the data-cache prefetcher offering from registered
state; the caches', BTB's, direction counters' and MOP table's arrays organized onto macros,
and the RAM wrappers mapping arrays of 4,096 bits and less onto a macro where the tiling
uses at least 60 % of it.

``make synth CONFIG=bringup-min SYN_CORES=2`` on that RTL (the integration tree before its
last documentation and test commits; no RTL changed after it but the constraint below):
54 min in Yosys and 7 min of timing on a machine shared with eight other builds (2.3 GB
peak). Slow corner: core_clk setup WNS -150.3 ps, TNS -458.3 ps over 55,426 endpoints (from
-1,118.6 ps and TNS -3,475,173 ps on the RTL before the cut); hold +47.8 ps; sys_clk
+2,029.9 ps; jtag_tck +2,273.3 ps. Fast corner: core_clk setup +1,238.6 ps, hold -2.0 ps
(TNS -89.4 ps, before placement and clock-tree synthesis). Area 76,397.6 um2, 569,946 cells,
55,883 flops, 27 macros (was 129,152 um2, 975,641 cells, 133,826 flops, no macro).

The failing core-clock paths, slow corner (failing endpoints of the pair):

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
     - Cells
     - Failing
     - End point
   * - u_exec (``i_branch_arb/kill_mask_o``, a flop)
     - u_hpm
     - -150.3
     - 55
     - 1
     - an event register at the monitor's input (the kill reaches a unit's event count
       through that unit's logic in the same cycle)
   * - u_exec (``kill_mask_o``)
     - u_dcache
     - -134.2
     - 54
     - 7
     - the load pipe's early nack and the tag RAM address of pipe 0 (a load's kill in the
       load-store pipe reaches the data cache's request in its cycle)

The clock crossings: the report first listed 256 paths from ``time_i`` into the time
crossing FIFO's storage as unsynchronized core-to-system crossings (-73.5 ps under the
crossing max delay): each bit of the bus port is named ``time_i[n]``, which the constraint's
port test did not match, so the port had the core clock's input delay. The constraint now
matches every bit; the timing step was run again on the same netlist with it (the flow's
``run`` of ``syn/sta.tcl`` and ``syn/check_reports.py``): every crossing path ends at a
synchronizer or starts at an asynchronous FIFO's storage (core to system 551, system to core
437, core to JTAG 44, JTAG to core 565), none other, with the max delay met by +1,152.7 ps
at the slow corner and +1,908.4 ps at the fast one; the AXI outputs all start at
system-clock flops. The core-clock figures above are the same in both reports. The check's
line: ``make synth bringup-min: timing NOT MET; core_clk (2500 ps) NOT met: setup WNS
-150.3 ps at WC, hold WNS -2.0 ps at BC; sys_clk (4000 ps) met; jtag_tck (20000 ps) met;
clock crossings met``.

vision-host was not synthesized with these changes (its run takes one to three hours here).

The remaining work is in the front end (the fetch block queue to the MOP table lookup in
one cycle), in the branch kill's fan-out (the killed-range compare of every unit, and the
event counts that depend on it, in the cycle of the kill) and in the flush consumers of
fetch and the instruction cache, which still spend about 56 levels after the registered
flush.

Changes proposed in the RTL
===========================

From the first bringup-min run above. The interrupt inputs are synchronized since the second
run; the commit and counter items are made in the third run's RTL (the counters register the
selected increment per counter, and reads add the pending increment, so no lag is visible);
the RAM wrapper item is made since (section "Arrays and memory macros"), with no synthesis
run on it yet. Left from the third run:
the front end's block queue to the MOP table lookup, the branch kill's fan-out and the flush
consumers in fetch and the instruction cache (table above).

* Interrupt inputs (ROB and trap, ``irq_*`` ports): register them at the core boundary before
  the interrupt check. Today ``irq_m_soft_i`` reaches every unit through the trap decision and
  the flush in one cycle (-2,055.6 ps, 11,671 failing endpoints). One more cycle of interrupt
  latency, no cycle target involved.
* Commit to flush and redirect (ROB, ``u_rob.i_core``): the head decision of cycle C drives the
  flush of every unit and the commit redirect in C; register the flush, its ROB identifier and
  the redirect and broadcast them in C+1 from flops (-1,250.9 ps into the data cache, -1,240.6
  into fetch, 7,370 failing endpoints from ``head_q``). Exceptions, interrupts and commit-time
  redirects restart one cycle later; branch mispredicts redirect from execute and keep their
  figure. The MOP-table path from the ROB bank bypass (-493.2 ps) goes the same way.
* Counters (``u_hpm``): register the summed event increments one cycle before the 64-bit
  counter add (-1,732.6 ps from ``head_q``, 512 endpoints); a counter then lags its events by
  one cycle, which the counter CSR reads can allow, or the retirement count can be taken from
  a registered copy in the ROB.
* RAM wrappers (``rtl/common/asap7``, for layout): map arrays of 2,048 to 4,096 bits onto a
  macro where the tiling wastes little, for example a 64 x 64 data-cache bank on one
  fakeregfile_64x64 used as a single port, a 32 x 128 instruction-cache bank on three
  fakeram_32x46; this would take about 480,000 cells out of bringup-min, which is far past the
  40,000 cells that route whole. Made since, by the rules of section "Arrays and memory
  macros" (the instruction-cache bank on three fakeram_32x46, the data-cache bank on one
  fakeregfile_64x64); its effect on cells and synthesis time is not yet measured.

Register file and payload in a production version
=================================================

* Register file (``wh_prf``, 128 x 64 at vision-host, 15 read and 6 write ports): four of the
  read ports serve only the commit trace (``CommitWidth`` reads of the retiring destinations).
  The trace value can instead be captured from the write-back buses into a small per-ROB-bank
  side table, or read one cycle later from a slow replica, which removes those ports from the
  critical array. For the remaining 11 reads, a production core replicates the array per
  cluster of execution ports (for example one copy for ALU0, BRU and MEM0, one for ALU1, MDU
  and MEM1, each with all 6 writes and 5 to 6 reads), which halves the read-multiplexer depth
  and the wiring per copy, or banks it by register number (four banks of 32, rename allocating
  each group's destinations across banks) so that each bank has fewer write ports; a full-custom
  multi-port register-file macro would replace either, none being in the platform.
* Scheduler payload (``wh_sched_payload``, 22,464 bits, 4 writes and 8 reads): bank it by
  dispatch slot (4 banks of 12 entries, one write port each, the entry index choosing the
  bank), and give each issue port its own read copy only of the fields it uses (a memory pipe
  needs no ALU control, an ALU lane no memory size); or read it in the select stage from
  1R1W RAM copies, one per issue port, with the grant index as address, which fits a
  fakeregfile-like macro of 64 x 64 per copy and field group.

vision-host after the stage-map cuts
====================================

``make synth CONFIG=vision-host`` of the RTL with the stage-map cuts (the previous release,
before this release's changes), ``SYN_CORES=2``, on a machine shared with eight simulation
builds: synthesis 2 h 50 min (6.5 GB peak), then OpenSTA. Slow corner, before placement,
reset ports not timed:

* core_clk setup WNS -767.0 ps, TNS -375,955.4 ps (144,017 endpoints timed); -2,636.4 ps
  before the cuts. sys_clk +2,025.9 ps, jtag_tck +2,273.3 ps, the crossings' max-delay group
  +1,204.9 ps. Hold (fast corner): core_clk +7.5 ps.
* 1,682,514 cells, 138,559 flip-flops, 121 macros (32 fakeram7_128x64, 3 fakeram7_64x256,
  8 fakeram7_64x28, 4 fakeram_256x128, 16 fakeram_256x64, 42 fakeregfile_128x64, 16
  fakeregfile_32x46), 251,026 um2.
* Worst paths: all of the ten worst start at the aligner's fetch-buffer read pointer
  (``u_fetch.u_align/ibuf_rd_q``) and end in decode: its group-split counter
  (``split_cnt_q``, -767.0 ps, 76 levels), its output register's micro-operation fields and
  the pending-pair register of ``wh_mop_pend`` (-448 to -422 ps, 66 and 67 levels). The
  four-slot D1 stage (held-slot select, RVC expansion, decode, the group cut) does not fit
  the cycle at vision-host; at bringup-min's two slots it does.

The RTL with the load request without the kill, pairs on the branch port, the parked
prefetch and the lagged predictor history (commit 31e5dd5) is synthesized at bringup-min
only: section "Timing of these constraints". vision-host has not been synthesized on it.
