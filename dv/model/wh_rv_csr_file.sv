// Control and status registers of the reference model: the M- and S-mode registers of the
// RISC-V privileged specification that the design implements, the counters, and the custom
// core-control register CSR_MWHCTL, and the core debug registers dcsr, dpc and dscratch0 of
// the RISC-V debug specification ("RISC-V External Debug Support", "Core Debug Registers"),
// accessible only in debug mode. WARL fields follow Spike where the specification leaves a
// choice, so the model can be checked against Spike (see the test plan).
class wh_rv_csr_file;

  // mstatus fields
  localparam int unsigned StSie = 1;
  localparam int unsigned StMie = 3;
  localparam int unsigned StSpie = 5;
  localparam int unsigned StMpie = 7;
  localparam int unsigned StSpp = 8;
  localparam int unsigned StMppLo = 11;
  localparam int unsigned StMprv = 17;
  localparam int unsigned StSum = 18;
  localparam int unsigned StMxr = 19;
  localparam int unsigned StTvm = 20;
  localparam int unsigned StTw = 21;
  localparam int unsigned StTsr = 22;

  localparam bit [63:0] MstatusWrMask = 64'h0000_0000_007E_19AA;
  localparam bit [63:0] SstatusRdMask = 64'h8000_0003_000D_E762;
  localparam bit [63:0] SstatusWrMask = 64'h0000_0000_000C_0122;
  localparam bit [63:0] MstatusXl = 64'h0000_000A_0000_0000;  // UXL = SXL = 2 (64-bit)
  localparam bit [63:0] MisaValue = 64'h8000_0000_0014_1105;  // RV64 A C I M S U
  localparam bit [63:0] MedelegMask = 64'h0000_0000_0000_B3FE;
  localparam bit [63:0] MidelegMask = 64'h0000_0000_0000_0222;  // SSI, STI, SEI
  localparam bit [63:0] MieMask = 64'h0000_0000_0000_0AAA;
  localparam bit [63:0] MipSwMask = 64'h0000_0000_0000_0222;  // written by M-mode software
  localparam bit [63:0] SipSwMask = 64'h0000_0000_0000_0002;  // SSIP
  localparam bit [63:0] MwhctlMask = 64'h0000_0000_0000_0001;
  // dcsr: xdebugver 31:28 = 4 (read-only), ebreakm 15, ebreaks 13, ebreaku 12, stepie 11,
  // stopcount 10, stoptime 9, cause 8:6 (read-only), step 2, prv 1:0.
  localparam bit [63:0] DcsrReset = 64'h0000_0000_4000_0003;
  localparam bit [63:0] DcsrWrMask = 64'h0000_0000_0000_BE07;
  localparam int unsigned DcsrPrvLo = 0;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrCauseLo = 6;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;

  bit [1:0] priv;
  bit [63:0] mstatus;
  bit [63:0] medeleg;
  bit [63:0] mideleg;
  bit [63:0] mie;
  bit [63:0] mip_sw;  // pending bits written by software
  bit [63:0] mip_hw;  // pending bits from the interrupt inputs
  bit [63:0] mtvec;
  bit [63:0] mcounteren;
  bit [63:0] mcountinhibit;
  bit [63:0] mscratch;
  bit [63:0] mepc;
  bit [63:0] mcause;
  bit [63:0] mtval;
  bit [63:0] stvec;
  bit [63:0] scounteren;
  bit [63:0] sscratch;
  bit [63:0] sepc;
  bit [63:0] scause;
  bit [63:0] stval;
  bit [63:0] satp;
  bit [63:0] mwhctl;
  bit [63:0] mhpmevent[32];
  bit [63:0] hpmcounter[32];  // model-only values: 0 cycle, 2 instret, 3..31 events
  bit [63:0] hart_id;
  // Debug mode and its registers.
  bit debug_mode;
  bit [63:0] dcsr;
  bit [63:0] dpc;
  bit [63:0] dscratch0;

  function new();
    reset();
  endfunction

  function void reset();
    priv = 2'b11;
    mstatus = '0;
    medeleg = '0;
    mideleg = '0;
    mie = '0;
    mip_sw = '0;
    mip_hw = '0;
    mtvec = '0;
    mcounteren = '0;
    mcountinhibit = '0;
    mscratch = '0;
    mepc = '0;
    mcause = '0;
    mtval = '0;
    stvec = '0;
    scounteren = '0;
    sscratch = '0;
    sepc = '0;
    scause = '0;
    stval = '0;
    satp = '0;
    mwhctl = '0;
    hart_id = '0;
    debug_mode = 1'b0;
    dcsr = DcsrReset;
    dpc = '0;
    dscratch0 = '0;
    foreach (mhpmevent[i]) mhpmevent[i] = '0;
    foreach (hpmcounter[i]) hpmcounter[i] = '0;
  endfunction

  function bit [63:0] mip();
    return mip_sw | mip_hw;
  endfunction

  function bit [1:0] mpp();
    return mstatus[StMppLo+:2];
  endfunction

  // Counters whose value the model cannot know: a read takes the core's value.
  static function bit is_counter(bit [11:0] addr);
    return (addr inside {[12'hB00 : 12'hB1F], [12'hC00 : 12'hC1F]}) && (addr[4:0] != 5'd1 ||
                                                                         addr[11:8] == 4'hC);
  endfunction

  // Implementation identifiers, compared loosely like counters.
  static function bit is_impl_id(bit [11:0] addr);
    return addr inside {12'hF11, 12'hF12, 12'hF13};
  endfunction

  // Access check shared by reads and writes: existence, privilege, read-only, TVM, counter
  // enables. Returns 1 when the access is legal.
  function bit access_ok(bit [11:0] addr, bit write);
    if (!exists(addr)) return 1'b0;
    if (priv < addr[9:8]) return 1'b0;
    // 0x7B0..0x7BF are debug-mode registers: illegal outside debug mode.
    if (addr[11:4] == 8'h7B && !debug_mode) return 1'b0;
    if (write && addr[11:10] == 2'b11) return 1'b0;
    if (addr == 12'h180 && priv == 2'b01 && mstatus[StTvm]) return 1'b0;
    if (addr[11:5] == 7'b1100_000) begin  // 0xC00..0xC1F user counters
      if (priv < 2'b11 && !mcounteren[addr[4:0]]) return 1'b0;
      if (priv == 2'b00 && !scounteren[addr[4:0]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit exists(bit [11:0] addr);
    if (addr inside {12'h100, 12'h104, 12'h105, 12'h106, 12'h140, 12'h141, 12'h142, 12'h143,
                     12'h144, 12'h180})
      return 1'b1;
    if (addr inside {12'h300, 12'h301, 12'h302, 12'h303, 12'h304, 12'h305, 12'h306, 12'h320,
                     12'h340, 12'h341, 12'h342, 12'h343, 12'h344, 12'h7B0, 12'h7B1,
                     12'h7B2, 12'h7C0})
      return 1'b1;
    if (addr inside {[12'h323 : 12'h33F]}) return 1'b1;
    if (addr inside {12'hB00, 12'hB02, [12'hB03 : 12'hB1F]}) return 1'b1;
    if (addr inside {[12'hC00 : 12'hC1F]}) return 1'b1;
    if (addr inside {12'hF11, 12'hF12, 12'hF13, 12'hF14}) return 1'b1;
    return 1'b0;
  endfunction

  function bit [63:0] read(bit [11:0] addr);
    unique case (addr)
      12'h100: return (mstatus | MstatusXl) & SstatusRdMask;
      12'h104: return mie & mideleg;
      12'h105: return stvec;
      12'h106: return scounteren;
      12'h140: return sscratch;
      12'h141: return sepc;
      12'h142: return scause;
      12'h143: return stval;
      12'h144: return mip() & mideleg;
      12'h180: return satp;
      12'h300: return mstatus | MstatusXl;
      12'h301: return MisaValue;
      12'h302: return medeleg;
      12'h303: return mideleg;
      12'h304: return mie;
      12'h305: return mtvec;
      12'h306: return mcounteren;
      12'h320: return mcountinhibit;
      12'h340: return mscratch;
      12'h341: return mepc;
      12'h342: return mcause;
      12'h343: return mtval;
      12'h344: return mip();
      12'h7B0: return dcsr;
      12'h7B1: return dpc;
      12'h7B2: return dscratch0;
      12'h7C0: return mwhctl;
      12'hF14: return hart_id;
      12'hC01: return 64'h0;  // time: compared loosely
      default: begin
        if (addr inside {[12'h323 : 12'h33F]}) return mhpmevent[addr[4:0]];
        if (addr inside {[12'hB00 : 12'hB1F], [12'hC00 : 12'hC1F]}) begin
          return hpmcounter[addr[4:0]];
        end
        return 64'h0;  // mvendorid, marchid, mimpid: compared loosely
      end
    endcase
  endfunction

  function void write(bit [11:0] addr, bit [63:0] value);
    unique case (addr)
      12'h100: mstatus = (mstatus & ~SstatusWrMask) | (value & SstatusWrMask);
      12'h104: mie = (mie & ~mideleg) | (value & mideleg);
      12'h105: stvec = value & ~64'h2;
      12'h106: scounteren = value & 64'hFFFF_FFFF;
      12'h140: sscratch = value;
      12'h141: sepc = value & ~64'h1;
      12'h142: scause = value;
      12'h143: stval = value;
      12'h144: mip_sw = (mip_sw & ~(mideleg & SipSwMask)) | (value & mideleg & SipSwMask);
      12'h180: begin
        // Modes other than bare and Sv39 are ignored, like Spike.
        if (value[63:60] == 4'd0 || value[63:60] == 4'd8) begin
          satp = value & 64'hF000_FFFF_FFFF_FFFF;
          if (value[63:60] == 4'd0) satp = '0;
        end
      end
      12'h300: begin
        mstatus = (mstatus & ~MstatusWrMask) | (value & MstatusWrMask);
        if (mstatus[StMppLo+:2] == 2'b10) mstatus[StMppLo+:2] = 2'b00;
      end
      12'h302: medeleg = value & MedelegMask;
      12'h303: mideleg = value & MidelegMask;
      12'h304: mie = value & MieMask;
      12'h305: mtvec = value & ~64'h2;
      12'h306: mcounteren = value & 64'hFFFF_FFFF;
      12'h320: mcountinhibit = value & 64'hFFFF_FFFD;
      12'h340: mscratch = value;
      12'h341: mepc = value & ~64'h1;
      12'h342: mcause = value;
      12'h343: mtval = value;
      12'h344: mip_sw = (mip_sw & ~MipSwMask) | (value & MipSwMask);
      12'h7B0: begin
        dcsr = (dcsr & ~DcsrWrMask) | (value & DcsrWrMask);
        // prv is WARL over the implemented privileges: 2 (no H mode) is written as U.
        if (dcsr[DcsrPrvLo+:2] == 2'b10) dcsr[DcsrPrvLo+:2] = 2'b00;
      end
      12'h7B1: dpc = value & ~64'h1;
      12'h7B2: dscratch0 = value;
      12'h7C0: mwhctl = value & MwhctlMask;
      default: begin
        if (addr inside {[12'h323 : 12'h33F]}) mhpmevent[addr[4:0]] = value;
        if (addr inside {[12'hB00 : 12'hB1F]}) hpmcounter[addr[4:0]] = value;
      end
    endcase
  endfunction

  // Trap entry: returns the handler address. Delegation follows medeleg/mideleg for traps
  // taken from S or U.
  function bit [63:0] trap_enter(bit is_irq, bit [4:0] cause, bit [63:0] epc, bit [63:0] tval);
    bit [63:0] deleg = is_irq ? mideleg : medeleg;
    bit [63:0] cause_value = {is_irq, 58'h0, cause};
    bit [63:0] vec;
    if (priv != 2'b11 && deleg[cause]) begin
      scause = cause_value;
      sepc = epc;
      stval = tval;
      mstatus[StSpie] = mstatus[StSie];
      mstatus[StSie] = 1'b0;
      mstatus[StSpp] = priv[0];
      priv = 2'b01;
      vec = {stvec[63:2], 2'b00};
      if (is_irq && stvec[0]) vec += 64'(cause) << 2;
    end else begin
      mcause = cause_value;
      mepc = epc;
      mtval = tval;
      mstatus[StMpie] = mstatus[StMie];
      mstatus[StMie] = 1'b0;
      mstatus[StMppLo+:2] = priv;
      priv = 2'b11;
      vec = {mtvec[63:2], 2'b00};
      if (is_irq && mtvec[0]) vec += 64'(cause) << 2;
    end
    return vec;
  endfunction

  function bit [63:0] mret();
    priv = mstatus[StMppLo+:2];
    mstatus[StMie] = mstatus[StMpie];
    mstatus[StMpie] = 1'b1;
    mstatus[StMppLo+:2] = 2'b00;
    if (priv != 2'b11) mstatus[StMprv] = 1'b0;
    return mepc;
  endfunction

  function bit [63:0] sret();
    priv = {1'b0, mstatus[StSpp]};
    mstatus[StSie] = mstatus[StSpie];
    mstatus[StSpie] = 1'b1;
    mstatus[StSpp] = 1'b0;
    mstatus[StMprv] = 1'b0;
    return sepc;
  endfunction

  // Debug-mode entry (RISC-V debug specification, "Debug Mode"): dpc = the instruction that
  // did not execute, dcsr.cause and dcsr.prv, M-mode; no other register changes.
  function void debug_enter(bit [2:0] cause, bit [63:0] epc);
    dpc = epc;
    dcsr[DcsrCauseLo+:3] = cause;
    dcsr[DcsrPrvLo+:2] = priv;
    priv = 2'b11;
    debug_mode = 1'b1;
  endfunction

  // DRET: the privilege from dcsr.prv (MPRV cleared when it is below M), resume at dpc.
  function bit [63:0] dret();
    priv = dcsr[DcsrPrvLo+:2];
    if (priv != 2'b11) mstatus[StMprv] = 1'b0;
    debug_mode = 1'b0;
    return dpc;
  endfunction

  // EBREAK enters debug mode at the current privilege (dcsr.ebreakm/ebreaks/ebreaku).
  function bit ebreak_to_debug();
    unique case (priv)
      2'b11:   return dcsr[DcsrEbreakm];
      2'b01:   return dcsr[DcsrEbreaks];
      2'b00:   return dcsr[DcsrEbreaku];
      default: return 1'b0;
    endcase
  endfunction

  // Counters stop in debug mode with dcsr.stopcount.
  function bit counters_stopped();
    return debug_mode && dcsr[DcsrStopcount];
  endfunction

  // Highest-priority pending and enabled interrupt, or -1. M-level interrupts (not
  // delegated) come before S-level ones; within a level the order is external, software,
  // timer.
  function int pending_interrupt();
    bit [63:0] pend = mip() & mie;
    bit [63:0] m_en = (priv != 2'b11 || mstatus[StMie]) ? (pend & ~mideleg) : '0;
    bit [63:0] s_en = (priv == 2'b00 || (priv == 2'b01 && mstatus[StSie])) ? (pend & mideleg) : '0;
    int order[6] = '{11, 3, 7, 9, 1, 5};
    if (debug_mode) return -1;  // no interrupt is taken in debug mode
    foreach (order[i]) if (m_en[order[i]]) return order[i];
    foreach (order[i]) if (s_en[order[i]]) return order[i];
    return -1;
  endfunction

  // Whether interrupt `cause` could be taken now (used when the core reports one).
  function bit interrupt_enabled(int cause);
    bit [63:0] bitmask = 64'h1 << cause;
    if (debug_mode) return 1'b0;
    if ((mie & bitmask) == 0) return 1'b0;
    if (mideleg[cause]) return priv == 2'b00 || (priv == 2'b01 && mstatus[StSie]);
    return priv != 2'b11 || mstatus[StMie];
  endfunction

endclass
