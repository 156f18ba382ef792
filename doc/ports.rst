==================
Ports of wh_core
==================

Every port of ``rtl/top/wh_core.sv``, grouped as the module declares them. Widths use the
configuration package's names (``CommitWidth`` is 4 at vision-host and 2 at bringup-min,
``AxiIdWidth`` 3, ``PAddrWidth`` 40, ``AxiDataWidth`` 128). Domain is the clock a port is
sampled or launched by: ``core`` (``clk_i``), ``sys`` (``sys_clk_i``), ``tck``
(``jtag_tck_i``) or ``async`` (synchronized inside the core through the common cells).

The reset column gives an output's value while its domain's reset is held (the registers are
reset synchronously, so the clock must run during reset): ``0`` is a reset register;
``held`` is a datapath register without reset, whose value means something only while the
valid of its group is 1 (a netlist started from X shows X there until the first transfer);
``comb`` follows other outputs of the same table. Inputs list what the core expects of them
during reset.

Parameters
==========

=================== ================= ====================================================
Parameter           Default           Meaning
=================== ================= ====================================================
``DmiPort``         0                 0: JTAG debug transport on the ``jtag_*`` pins;
                                      1: flat DMI ports ``dmi_*`` (core domain)
``JtagIdcode``      ``32'h0000_0001`` IDCODE register of the JTAG transport (bit 0 is 1)
``MemMap``          ``DefaultMemMap`` Physical memory map (``wh_cfg_pkg::mem_map_t``): four
                                      regions with their attributes and the debug region's
                                      base; checked at elaboration (integration guide,
                                      "Memory map")
``MtvecResetBoot``  1                 1: mtvec resets to ``boot_addr_i``; 0: to
                                      ``MtvecResetValue``
``MtvecResetValue`` ``64'h0``         mtvec's reset value when ``MtvecResetBoot`` is 0
                                      (bits 1:0 taken as 0, direct mode)
``AxiNonSecure``    0                 AxPROT[1] of every AXI access: 0 secure,
                                      1 non-secure
=================== ================= ====================================================

Clocks and resets
=================

================ ====== ===== ====== ======================================================
Port             Dir    Width Domain Description
================ ====== ===== ====== ======================================================
``clk_i``        in     1     \-     Core clock, 400 MHz.
``rst_i``        in     1     async  Core reset, active high; synchronized by
                                     ``wh_rst_sync`` inside the core. Held for at least 8
                                     cycles of the slower clock with both clocks running.
                                     The hart's reset is a register after the synchronizer:
                                     it is asserted at the first ``clk_i`` edge after
                                     ``rst_i`` rises and released three edges after it
                                     falls.
``sys_clk_i``    in     1     \-     AXI system clock, 250 MHz.
``sys_rst_i``    in     1     async  System reset, active high; synchronized inside the
                                     core. Resets the AXI-side half of the bus interface.
================ ====== ===== ====== ======================================================

Hart configuration
==================

================ ====== ===== ====== ======================================================
Port             Dir    Width Domain Description
================ ====== ===== ====== ======================================================
``hart_id_i``    in     64    static ``mhartid``; stable from before reset is released.
``boot_addr_i``  in     64    static The first fetch address after reset, 4-byte aligned
                                     (bits 1:0 are ignored); mtvec's reset value when
                                     ``MtvecResetBoot`` is 1. Stable from before reset is
                                     released.
================ ====== ===== ====== ======================================================

Interrupts and time
===================

================= ====== ===== ====== =====================================================
Port              Dir    Width Domain Description
================= ====== ===== ====== =====================================================
``irq_m_ext_i``   in     1     async  M-mode external interrupt (PLIC context), level.
``irq_m_timer_i`` in     1     async  M-mode timer interrupt (ACLINT MTIP), level.
``irq_m_soft_i``  in     1     async  M-mode software interrupt (ACLINT MSIP), level.
``irq_s_ext_i``   in     1     async  S-mode external interrupt (PLIC context), level;
                                      ``mip.SEIP`` reads it ORed with the software bit.
``time_i``        in     64    sys    Platform time (``mtime``), crossed into the core
                                      domain through a dual-clock FIFO; read by ``rdtime``
                                      and compared with ``stimecmp``.
================= ====== ===== ====== =====================================================

Each interrupt line passes a two-flop synchronizer (``wh_sync``) in the core clock domain; a
level must stay high until software clears its source.

Debug transport (JTAG, used when DmiPort = 0)
=============================================

================= ====== ===== ====== =====================================================
Port              Dir    Width Domain Description
================= ====== ===== ====== =====================================================
``jtag_tck_i``    in     1     \-     Test clock.
``jtag_tms_i``    in     1     tck    Test mode select, sampled on the rising edge.
``jtag_tdi_i``    in     1     tck    Test data in, sampled on the rising edge.
``jtag_trst_ni``  in     1     async  Test reset, active low; resets the TAP, the DMI
                                      crossing and the transport's DMI state. Low from
                                      power-up (integration guide, "Debug").
``jtag_tdo_o``    out    1     tck    Test data out, launched on the falling edge. Reset: 0,
                                      at once while ``jtag_trst_ni`` is low.
``jtag_tdo_oe_o`` out    1     tck    Output enable of ``jtag_tdo_o``: 1 in Shift-IR and
                                      Shift-DR only. Reset: 0, at once while
                                      ``jtag_trst_ni`` is low, also with TCK stopped.
================= ====== ===== ====== =====================================================

With ``DmiPort = 1`` the JTAG inputs are unused and both outputs are 0.

Debug transport (flat DMI, used when DmiPort = 1)
=================================================

A request is taken in a cycle with ``dmi_req_valid_i`` and ``dmi_req_ready_o`` both 1; a
response in a cycle with ``dmi_resp_valid_o`` and ``dmi_resp_ready_i`` both 1 (the DMI of
RISC-V External Debug Support 0.13.2: op 0 nop, 1 read, 2 write; response op 0 success, 2
failed, 3 busy).

==================== ====== ===== ====== ===================================================
Port                 Dir    Width Domain Description
==================== ====== ===== ====== ===================================================
``dmi_req_valid_i``  in     1     core   Request valid; 0 during reset.
``dmi_req_ready_o``  out    1     core   Request ready: 1 while no response waits, else
                                         combinationally ``dmi_resp_ready_i`` (a path from
                                         that input). Reset: 1.
``dmi_req_addr_i``   in     7     core   Debug-module register address.
``dmi_req_data_i``   in     32    core   Write data.
``dmi_req_op_i``     in     2     core   Operation.
``dmi_resp_valid_o`` out    1     core   Response valid. Reset: 0.
``dmi_resp_ready_i`` in     1     core   Response ready.
``dmi_resp_data_o``  out    32    core   Read data. Reset: held.
``dmi_resp_op_o``    out    2     core   Response status. Reset: held.
==================== ====== ===== ====== ===================================================

With ``DmiPort = 0`` the request inputs are unused and the outputs are 0.

Debug and power status
======================

================ ====== ===== ====== ======================================================
Port             Dir    Width Domain Description
================ ====== ===== ====== ======================================================
``ndmreset_o``   out    1     core   dmcontrol.ndmreset: reset for the rest of the SoC
                                     (active high), high for at least 16 cycles. A
                                     register of the core clock domain, in step with the
                                     hart's reset. Must not drive ``rst_i``: the core
                                     resets itself. Reset: 0.
``halted_o``     out    1     core   1 while the hart is in debug mode. Reset: 0.
``wfi_o``        out    1     core   1 while a WFI waits at the ROB head for an interrupt
                                     (every older instruction has retired; committed stores
                                     may still drain and AXI transfers may still be
                                     outstanding). A hint only: see the integration guide,
                                     "Clock gating around WFI". Reset: 0.
================ ====== ===== ====== ======================================================

AXI4 master (sys domain)
========================

AMBA AXI4; every output leaves a register of the system clock domain. Every valid is 0
during ``sys_rst_i`` and, after its synchronizer, during ``rst_i`` (its payload is
``held``); ``axi_r_ready_o`` and ``axi_b_ready_o`` are 1 then, so the fabric keeps
``axi_r_valid_i`` and ``axi_b_valid_i`` at 0 during either reset. The transfer rules
(bursts, AxCACHE, AxPROT, W before AW, errors) are in the integration guide's section "AXI4
master"; there is no AxQOS, AxREGION or AxUSER.

=================== ====== =============== ==================================================
Port                Dir    Width           Description
=================== ====== =============== ==================================================
``axi_aw_valid_o``  out    1               Write address valid. Reset: 0. May follow the
                                           burst's first W beat (see the integration guide,
                                           "AXI4 master").
``axi_aw_ready_i``  in     1               Write address ready.
``axi_aw_id_o``     out    AxiIdWidth      Write ID (8 IDs, allocated per transaction).
``axi_aw_addr_o``   out    PAddrWidth      Physical byte address.
``axi_aw_len_o``    out    8               Beats minus one.
``axi_aw_size_o``   out    3               Bytes a beat, log2.
``axi_aw_burst_o``  out    2               ``2'b01`` (INCR), a constant.
``axi_aw_lock_o``   out    1               0, a constant.
``axi_aw_cache_o``  out    4               1111 line transfer (every instruction fetch
                                           too), 0000 device single transfer.
``axi_aw_prot_o``   out    3               [0] privileged access, [1] non-secure
                                           (``AxiNonSecure``), [2] instruction.
``axi_w_valid_o``   out    1               Write data valid. Reset: 0.
``axi_w_ready_i``   in     1               Write data ready.
``axi_w_data_o``    out    AxiDataWidth    Write data.
``axi_w_strb_o``    out    AxiDataWidth/8  Byte strobes.
``axi_w_last_o``    out    1               Last beat of the burst.
``axi_b_valid_i``   in     1               Write response valid; 0 during either reset.
``axi_b_ready_o``   out    1               Write response ready. Reset: 1 (the registered
                                           ready of an empty input buffer).
``axi_b_id_i``      in     AxiIdWidth      Write response ID.
``axi_b_resp_i``    in     2               OKAY, SLVERR or DECERR (the last two are bus
                                           errors: see the register page, ``mbuserr``).
``axi_ar_valid_o``  out    1               Read address valid. Reset: 0.
``axi_ar_ready_i``  in     1               Read address ready.
``axi_ar_id_o``     out    AxiIdWidth      Read ID (8 IDs, allocated per transaction).
``axi_ar_addr_o``   out    PAddrWidth      Physical byte address.
``axi_ar_len_o``    out    8               Beats minus one.
``axi_ar_size_o``   out    3               Bytes a beat, log2.
``axi_ar_burst_o``  out    2               ``2'b01`` (INCR), a constant.
``axi_ar_lock_o``   out    1               0, a constant.
``axi_ar_cache_o``  out    4               As ``axi_aw_cache_o``.
``axi_ar_prot_o``   out    3               As ``axi_aw_prot_o``; [2] is 1 for fetches.
``axi_r_valid_i``   in     1               Read data valid; 0 during either reset.
``axi_r_ready_o``   out    1               Read data ready. Reset: 1 (the registered ready of
                                           an empty input buffer).
``axi_r_id_i``      in     AxiIdWidth      Read data ID; beats of different IDs may
                                           interleave.
``axi_r_data_i``    in     AxiDataWidth    Read data.
``axi_r_resp_i``    in     2               OKAY, SLVERR or DECERR per beat (an error on any
                                           beat of a refill fails the whole line).
``axi_r_last_i``    in     1               Last beat of the burst.
=================== ====== =============== ==================================================

Commit trace (core domain)
==========================

One record a cycle, in cycle C+2 for the retirements decided in cycle C (encodings and the
debug-entry record in the integration guide, "Commit trace").
``trace_valid_o``, ``trace_slot_valid_o``, ``trace_trap_o`` and ``trace_mem_valid_o`` reset to
0; every other field is ``held`` and meaningful only in a cycle with ``trace_valid_o``.

============================ ====== ====================== =====================================
Port                         Dir    Width                  Description
============================ ====== ====================== =====================================
``trace_valid_o``            out    1                      A retirement or a trap this cycle.
``trace_iretire_o``          out    3                      Instructions retired in the group
                                                           (each half of a pair counts).
``trace_trap_o``             out    1                      A trap was taken this cycle.
``trace_interrupt_o``        out    1                      The trap is an interrupt.
``trace_cause_o``            out    5                      Exception or interrupt code.
``trace_tval_o``             out    64                     The trap's tval.
``trace_trap_pc_o``          out    64                     The PC the trap saves in mepc or
                                                           sepc (debug entry: dpc).
``trace_priv_o``             out    2                      Privilege of the group
                                                           (0 U, 1 S, 3 M).
``trace_slot_valid_o``       out    CommitWidth            Retired slots, contiguous from 0 in
                                                           program order.
``trace_slot_pc_o``          out    CommitWidth x 64       PC of each retired instruction.
``trace_slot_instr_o``       out    CommitWidth x 32       Its encoding (a compressed one in
                                                           the low 16 bits).
``trace_slot_rvc_o``         out    CommitWidth            1 for a compressed instruction.
``trace_slot_itype_o``       out    CommitWidth x 4        Its E-Trace itype (0 none, 4
                                                           not-taken branch, 5 taken branch).
``trace_slot_rd_valid_o``    out    CommitWidth            It wrote an integer register.
``trace_slot_rd_o``          out    CommitWidth x 5        The register it wrote.
``trace_mem_valid_o``        out    1                      A store, an AMO or a successful SC
                                                           of the group wrote memory (cbo.zero
                                                           and a failed SC give none).
``trace_mem_slot_o``         out    2                      The store's slot.
``trace_mem_addr_o``         out    64                     Its virtual address.
``trace_mem_data_o``         out    64                     Its data, low bytes first (for an
                                                           AMO the value written).
``trace_mem_size_o``         out    2                      Its size, log2 of the bytes.
============================ ====== ====================== =====================================

Instruction trace ingress port (core domain)
============================================

The instruction trace interface of "Efficient Trace for RISC-V" (section "Instruction Trace
Interface") with ``CommitWidth`` blocks a cycle, block 0 the oldest, three cycles after the
commit decision. ``etrace_itype_o`` and ``etrace_iretire_o`` reset to 0 (an idle cycle is all
zero); the other fields are ``held``.

======================== ====== ====================== ==========================================
Port                     Dir    Width                  Description
======================== ====== ====================== ==========================================
``etrace_itype_o``       out    CommitWidth x 4        Block type, the specification's 4-bit
                                                       itype (values in the integration
                                                       guide, "Instruction trace port").
``etrace_iretire_o``     out    CommitWidth x 4        Halfwords retired by the block.
``etrace_ilastsize_o``   out    CommitWidth            Size of the block's last instruction:
                                                       0 two bytes, 1 four.
``etrace_iaddr_o``       out    CommitWidth x 64       Address of the block's first instruction.
``etrace_cause_o``       out    5                      Trap cause (with itype 1 or 2).
``etrace_tval_o``        out    64                     Trap value.
``etrace_priv_o``        out    3                      Privilege, with 4 for debug mode.
``etrace_context_o``     out    16                     The ASID (satp.ASID) as context.
======================== ====== ====================== ==========================================
