// Control and status registers of the reference model: the M- and S-mode registers of the
// RISC-V privileged specification that the design implements, the counters, and the custom
// core-control register CSR_MWHCTL, the core debug registers dcsr, dpc, dscratch0 and
// dscratch1 of the RISC-V debug specification ("RISC-V External Debug Support", "Core Debug
// Registers"), accessible only in debug mode, and the trigger registers tselect, tdata1..3
// and tinfo ("Trigger Module", wh_rv_triggers). Also: PMP ("Physical Memory Protection",
// pmp_regions entries, 4 KiB grain), menvcfg/senvcfg, Sstc (stimecmp), Sscofpmf (mhpmevent
// OF/xINH, scountovf, LCOFI) and the bus-error record mbuserr with its local interrupt. WARL fields
// follow Spike where the specification leaves a choice, so the model can be checked against Spike
// (see the test plan).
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
  localparam bit [63:0] MidelegMask = 64'h0000_0000_0000_2222;  // SSI, STI, SEI, LCOFI
  // Standard interrupts, LCOFI and the platform's bus-error interrupt (local interrupt 24).
  localparam int unsigned IrqSti = 5;
  localparam int unsigned IrqSei = 9;
  localparam int unsigned IrqLcofi = 13;
  localparam int unsigned IrqBusError = 24;
  localparam bit [63:0] MieMask = 64'h0000_0000_0100_2AAA;
  localparam bit [63:0] MipSwMask = 64'h0000_0000_0000_2222;  // written by M-mode software
  localparam bit [63:0] SipSwMask = 64'h0000_0000_0000_2002;  // SSIP, LCOFIP
  // Interrupt inputs of the platform: MEI, SEI, MTI, MSI (STIP comes from software or Sstc,
  // SSIP from software).
  localparam bit [63:0] IrqLineMask = 64'h0000_0000_0000_0A88;
  // menvcfg: FIOM 0, CBIE 5:4, CBCFE 6, CBZE 7, ADUE 61, PBMTE 62, STCE 63; senvcfg: FIOM,
  // CBIE, CBCFE, CBZE.
  localparam bit [63:0] MenvcfgMask = 64'hE000_0000_0000_00F1;
  localparam bit [63:0] SenvcfgMask = 64'h0000_0000_0000_00F1;
  localparam int unsigned EnvCbieLo = 4;
  localparam int unsigned EnvCbcfe = 6;
  localparam int unsigned EnvCbze = 7;
  localparam int unsigned EnvAdue = 61;
  localparam int unsigned EnvPbmte = 62;
  localparam int unsigned EnvStce = 63;
  // mhpmevent (Sscofpmf): OF 63, MINH 62, SINH 61, UINH 60.
  localparam int unsigned EvOf = 63;
  // Selectors of mhpmcounter3..10 (register reference, "Performance events"): the filter bits
  // 63:60 are kept, the event number 57:0 is stored when it names an event (0..59) and as 0
  // otherwise, VSINH and VUINH (59:58) read 0; mhpmevent11..31 read 0 and ignore writes.
  localparam bit [63:0] EvFilterMask = 64'hF000_0000_0000_0000;
  localparam bit [63:0] EvSelMask = 64'h03FF_FFFF_FFFF_FFFF;
  localparam bit [63:0] EvCount = 64'd60;
  // mcounteren.TM gates S-mode access to stimecmp (Sstc).
  localparam int unsigned CounterTm = 1;
  // PMP ("Physical Memory Protection"): up to 16 entries, pmpcfg A field encodings (0: OFF),
  // grain 2^(PmpG + 2) bytes = 4 KiB, pmpaddr holds physical address bits 55:2.
  localparam int unsigned PmpMaxRegions = 16;
  localparam int unsigned PmpG = 10;
  localparam bit [1:0] PmpTor = 2'd1;
  localparam bit [1:0] PmpNa4 = 2'd2;
  localparam bit [1:0] PmpNapot = 2'd3;
  localparam int unsigned PmpCfgR = 0;
  localparam int unsigned PmpCfgW = 1;
  localparam int unsigned PmpCfgX = 2;
  localparam int unsigned PmpCfgALo = 3;
  localparam int unsigned PmpCfgL = 7;
  localparam bit [63:0] PmpAddrMask = 64'h003F_FFFF_FFFF_FFFF;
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
  bit [63:0] menvcfg;
  bit [63:0] senvcfg;
  bit [63:0] stimecmp;
  bit buserr_pending;  // the bus-error record is valid: local interrupt 24 pending
  bit [63:0] time_now;  // platform time, set by the bench (model-only runs: steps taken)
  int unsigned pmp_regions = PmpMaxRegions;
  bit [7:0] pmpcfg[PmpMaxRegions];
  bit [63:0] pmpaddr[PmpMaxRegions];
  bit [63:0] mhpmevent[32];
  bit [63:0] hpmcounter[32];  // model-only values: 0 cycle, 2 instret, 3..31 events
  // Counters written by the instruction being stepped: a CSR write takes effect after the
  // writing instruction has otherwise completed (privileged specification, "Machine
  // Counter/Timer Registers"), so the written value replaces that instruction's increment.
  bit [31:0] counter_written;
  bit [63:0] hart_id;
  // Debug mode and its registers.
  bit debug_mode;
  bit [63:0] dcsr;
  bit [63:0] dpc;
  bit [63:0] dscratch0;
  bit [63:0] dscratch1;
  wh_rv_triggers trig;

  function new();
    trig = new();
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
    menvcfg = '0;
    senvcfg = '0;
    stimecmp = '0;  // reset value of the register map (doc/registers.rst)
    time_now = '0;
    buserr_pending = 1'b0;
    // The A and L fields of every entry reset to zero (the specification's PMP reset).
    foreach (pmpcfg[i]) pmpcfg[i] = '0;
    foreach (pmpaddr[i]) pmpaddr[i] = '0;
    hart_id = '0;
    debug_mode = 1'b0;
    dcsr = DcsrReset;
    dpc = '0;
    dscratch0 = '0;
    dscratch1 = '0;
    trig.reset();
    foreach (mhpmevent[i]) mhpmevent[i] = '0;
    foreach (hpmcounter[i]) hpmcounter[i] = '0;
    counter_written = '0;
  endfunction

  // mip as read: the software-writable bits OR the interrupt lines; with menvcfg.STCE, STIP is
  // time >= stimecmp and the software STIP bit is not used.
  function bit [63:0] mip();
    bit [63:0] v = mip_sw | mip_hw;
    v[IrqBusError] = buserr_pending;
    if (menvcfg[EnvStce]) v[IrqSti] = mip_hw[IrqSti] | (time_now >= stimecmp);
    return v;
  endfunction

  // The value CSRRS/CSRRC (and the immediate forms) modify: as read, except that SEIP is the
  // software-writable bit alone ("Machine Interrupt Registers": the external line is not
  // copied into it by a read-modify-write).
  function bit [63:0] rmw_base(bit [11:0] addr);
    bit [63:0] v = read(addr);
    if (addr == 12'h344) v[IrqSei] = mip_sw[IrqSei];
    return v;
  endfunction

  function bit [1:0] mpp();
    return mstatus[StMppLo+:2];
  endfunction

  // Counters whose value the model cannot know: a read takes the core's value.
  static function bit is_counter(bit [11:0] addr);
    return (addr inside {[12'hB00 : 12'hB1F], [12'hC00 : 12'hC1F]}) && (addr[4:0] != 5'd1 ||
                                                                         addr[11:8] == 4'hC);
  endfunction

  // Implementation identifiers, compared loosely like counters; so are the records of events
  // the model cannot see: the bus-error record (an asynchronous bus error) and the counter
  // overflow flags (counter values are the core's).
  static function bit is_impl_id(bit [11:0] addr);
    return addr inside {12'hF11, 12'hF12, 12'hF13, 12'h7C1, 12'hDA0};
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
    // stimecmp below M needs menvcfg.STCE and mcounteren.TM (Sstc).
    if (addr == 12'h14D && priv < 2'b11 && !(menvcfg[EnvStce] && mcounteren[CounterTm]))
      return 1'b0;
    if (addr[11:5] == 7'b1100_000) begin  // 0xC00..0xC1F user counters
      if (priv < 2'b11 && !mcounteren[addr[4:0]]) return 1'b0;
      if (priv == 2'b00 && !scounteren[addr[4:0]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit exists(bit [11:0] addr);
    if (addr inside {12'h100, 12'h104, 12'h105, 12'h106, 12'h10A, 12'h140, 12'h141, 12'h142,
                     12'h143, 12'h144, 12'h14D, 12'h180, 12'hDA0})
      return 1'b1;
    if (addr inside {12'h300, 12'h301, 12'h302, 12'h303, 12'h304, 12'h305, 12'h306, 12'h30A,
                     12'h320, 12'h340, 12'h341, 12'h342, 12'h343, 12'h344, 12'h7B0, 12'h7B1,
                     12'h7B2, 12'h7B3, 12'h7C0, 12'h7C1, 12'hF15})
      return 1'b1;
    // PMP: pmpcfg0, 2, ..., 14 (RV64) and pmpaddr0..63; entries past pmp_regions read zero.
    if (addr inside {[12'h3A0 : 12'h3AF]} && !addr[0]) return 1'b1;
    if (addr inside {[12'h3B0 : 12'h3EF]}) return 1'b1;
    if (addr inside {[12'h323 : 12'h33F]}) return 1'b1;
    if (wh_rv_triggers::is_trigger_csr(addr)) return 1'b1;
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
      12'h10A: return senvcfg;
      12'h14D: return stimecmp;
      12'hDA0: return scountovf();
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
      12'h30A: return menvcfg;
      12'h320: return mcountinhibit;
      12'h340: return mscratch;
      12'h341: return mepc;
      12'h342: return mcause;
      12'h343: return mtval;
      12'h344: return mip();
      12'h7B0: return dcsr;
      12'h7B1: return dpc;
      12'h7B2: return dscratch0;
      12'h7B3: return dscratch1;
      12'h7C0: return mwhctl;
      12'h7C1: return 64'h0;  // mbuserr: compared loosely
      12'hF14: return hart_id;
      12'hF15: return 64'h0;  // mconfigptr: no configuration structure
      12'hC01: return time_now;  // time: compared loosely on the core
      default: begin
        if (addr inside {[12'h323 : 12'h32A]}) return mhpmevent[addr[4:0]];
        if (wh_rv_triggers::is_trigger_csr(addr)) return trig.read(addr);
        if (addr inside {[12'h3A0 : 12'h3AF]}) return pmpcfg_read(int'(addr[3:1]));
        if (addr inside {[12'h3B0 : 12'h3EF]}) return pmpaddr_read(int'(addr) - 'h3B0);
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
      12'h10A: senvcfg = envcfg_warl(senvcfg, value, SenvcfgMask);
      12'h14D: stimecmp = value;
      12'h140: sscratch = value;
      12'h141: sepc = value & ~64'h1;
      12'h142: scause = value;
      12'h143: stval = value;
      12'h144: mip_sw = (mip_sw & ~(mideleg & SipSwMask)) | (value & mideleg & SipSwMask);
      12'h30A: menvcfg = envcfg_warl(menvcfg, value, MenvcfgMask);
      12'h180: begin
        // Modes other than bare and Sv39 are ignored; MODE 63:60, ASID 59:44 (16 bits, as
        // Spike has), PPN 43:0 are all kept.
        if (value[63:60] == 4'd0 || value[63:60] == 4'd8) begin
          satp = value;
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
      12'h344: begin
        bit [63:0] sw_mask = MipSwMask;
        // With Sstc enabled STIP is read-only (time >= stimecmp).
        if (menvcfg[EnvStce]) sw_mask[IrqSti] = 1'b0;
        mip_sw = (mip_sw & ~sw_mask) | (value & sw_mask);
      end
      12'h7B0: begin
        dcsr = (dcsr & ~DcsrWrMask) | (value & DcsrWrMask);
        // prv is WARL over the implemented privileges: 2 (no H mode) is written as U.
        if (dcsr[DcsrPrvLo+:2] == 2'b10) dcsr[DcsrPrvLo+:2] = 2'b00;
      end
      12'h7B1: dpc = value & ~64'h1;
      12'h7B2: dscratch0 = value;
      12'h7B3: dscratch1 = value;
      12'h7C0: mwhctl = value & MwhctlMask;
      12'h7C1: if (value == 0) buserr_pending = 1'b0;  // the record is the core's (read loosely)
      default: begin
        if (addr inside {[12'h323 : 12'h32A]}) begin
          mhpmevent[addr[4:0]] = (value & EvFilterMask) |
              (((value & EvSelMask) < EvCount) ? (value & EvSelMask) : 64'h0);
        end
        if (wh_rv_triggers::is_trigger_csr(addr)) trig.write(addr, value, debug_mode);
        if (addr inside {[12'h3A0 : 12'h3AF]}) pmpcfg_write(int'(addr[3:1]), value);
        if (addr inside {[12'h3B0 : 12'h3EF]}) pmpaddr_write(int'(addr) - 'h3B0, value);
        // mhpmcounter11..31 read 0 and ignore writes (the register page).
        if (addr inside {[12'hB00 : 12'hB0A]}) begin
          hpmcounter[addr[4:0]] = value;
          counter_written[addr[4:0]] = 1'b1;
        end
      end
    endcase
  endfunction

  // WARL write of menvcfg/senvcfg: the fields in `mask`; the reserved CBIE value 2 keeps the
  // previous field.
  static function bit [63:0] envcfg_warl(bit [63:0] old, bit [63:0] value, bit [63:0] mask);
    bit [63:0] v = value & mask;
    if (v[EnvCbieLo+:2] == 2'b10) v[EnvCbieLo+:2] = old[EnvCbieLo+:2];
    return v;
  endfunction

  // scountovf (Sscofpmf): the OF bits of mhpmevent3..31; below M, bits whose mcounteren bit
  // is clear read zero.
  function bit [63:0] scountovf();
    bit [63:0] v = '0;
    for (int i = 3; i < 32; i++) v[i] = mhpmevent[i][EvOf];
    if (priv != 2'b11) v &= mcounteren;
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------
  // PMP ("Physical Memory Protection")
  // ---------------------------------------------------------------------------------------
  function bit [1:0] pmp_mode(int i);
    return pmpcfg[i][PmpCfgALo+:2];
  endfunction

  // pmpcfg<2k>: the configuration bytes of entries 8k..8k+7.
  function bit [63:0] pmpcfg_read(int k);
    bit [63:0] v = '0;
    for (int j = 0; j < 8; j++) if (8 * k + j < int'(pmp_regions)) v[8*j+:8] = pmpcfg[8*k+j];
    return v;
  endfunction

  // A locked entry ignores writes. NA4 cannot be selected with a grain above 4 bytes and
  // becomes NAPOT; R = 0 with W = 1 is reserved and W is cleared (both as Spike).
  function void pmpcfg_write(int k, bit [63:0] value);
    for (int j = 0; j < 8; j++) begin
      int i = 8 * k + j;
      bit [7:0] b = value[8*j+:8] & 8'h9F;
      if (i >= int'(pmp_regions) || pmpcfg[i][PmpCfgL]) continue;
      if (b[PmpCfgALo+:2] == PmpNa4) b[PmpCfgALo+:2] = PmpNapot;
      if (!b[PmpCfgR]) b[PmpCfgW] = 1'b0;
      pmpcfg[i] = b;
    end
  endfunction

  // pmpaddr as read with the 4 KiB grain: NAPOT shows bits G-2..0 as ones, OFF and TOR show
  // bits G-1..0 as zeros.
  function bit [63:0] pmpaddr_read(int i);
    if (i >= int'(pmp_regions)) return '0;
    if (pmp_mode(i) == PmpNapot) return pmpaddr[i] | ((64'h1 << (PmpG - 1)) - 1);
    return pmpaddr[i] & ~((64'h1 << PmpG) - 1);
  endfunction

  // An entry is locked by its own L bit, and its address also by the next entry's L bit when
  // that entry is TOR.
  function void pmpaddr_write(int i, bit [63:0] value);
    if (i >= int'(pmp_regions) || pmpcfg[i][PmpCfgL]) return;
    if (i + 1 < int'(pmp_regions) && pmpcfg[i+1][PmpCfgL] && pmp_mode(i + 1) == PmpTor) return;
    pmpaddr[i] = value & PmpAddrMask;
  endfunction

  // Whether entry i matches physical address pa (byte addresses lo <= pa < hi).
  function bit pmp_match(int i, bit [63:0] pa);
    bit [63:0] lo;
    bit [63:0] hi;
    unique case (pmp_mode(
        i
    ))
      PmpTor: begin
        lo = (i == 0) ? 64'h0 : (pmpaddr[i-1] & ~((64'h1 << PmpG) - 1)) << 2;
        hi = (pmpaddr[i] & ~((64'h1 << PmpG) - 1)) << 2;
      end
      PmpNapot: begin
        bit [63:0] a = pmpaddr_read(i);
        bit [63:0] ones = a ^ (a + 64'h1);
        lo = (a & ~ones) << 2;
        hi = lo + ((ones + 64'h1) << 2);
      end
      default: return 1'b0;
    endcase
    return pa >= lo && pa < hi;
  endfunction

  // PMP check of one access at privilege `eff_priv` (fetch: x, load: r, store: w, AMO: r and
  // w). The lowest-numbered matching entry decides; M-mode is checked only against locked
  // entries; with no match M-mode passes and S/U fail. Every region boundary is 4 KiB
  // aligned, so a naturally aligned access lies in one region and one address is checked.
  function bit pmp_ok(bit [63:0] pa, bit [1:0] eff_priv, bit x, bit r, bit w);
    for (int i = 0; i < int'(pmp_regions); i++) begin
      if (!pmp_match(i, pa)) continue;
      if (eff_priv == 2'b11 && !pmpcfg[i][PmpCfgL]) return 1'b1;
      return (!x || pmpcfg[i][PmpCfgX]) && (!r || pmpcfg[i][PmpCfgR]) && (!w || pmpcfg[i][PmpCfgW]);
    end
    return eff_priv == 2'b11 || pmp_regions == 0;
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
  // timer, counter overflow, then the bus-error interrupt (a platform-defined priority).
  function int pending_interrupt();
    bit [63:0] pend = mip() & mie;
    bit [63:0] m_en = (priv != 2'b11 || mstatus[StMie]) ? (pend & ~mideleg) : '0;
    bit [63:0] s_en = (priv == 2'b00 || (priv == 2'b01 && mstatus[StSie])) ? (pend & mideleg) : '0;
    int order[8] = '{11, 3, 7, 9, 1, 5, 13, 24};
    if (debug_mode) return -1;  // no interrupt is taken in debug mode
    foreach (order[i]) if (m_en[order[i]]) return order[i];
    foreach (order[i]) if (s_en[order[i]]) return order[i];
    return -1;
  endfunction

  // The core took interrupt `cause`: the pending bits the hardware sets and software clears
  // (LCOFIP on a counter overflow, the bus-error record) are set as the core set them.
  function void hardware_pending(int cause);
    if (cause == IrqLcofi) mip_sw[IrqLcofi] = 1'b1;
    if (cause == IrqBusError) buserr_pending = 1'b1;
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
