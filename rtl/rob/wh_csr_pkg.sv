// CSR field positions, write masks and fixed values of the CSR file.
package wh_csr_pkg;

  import wh_pkg::*;
  import wh_cfg_pkg::*;

  // mstatus fields
  localparam int unsigned MstatusSie = 1;
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusSpie = 5;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusSpp = 8;
  localparam int unsigned MstatusMppLo = 11;
  localparam int unsigned MstatusMppHi = 12;
  localparam int unsigned MstatusMprv = 17;
  localparam int unsigned MstatusSum = 18;
  localparam int unsigned MstatusMxr = 19;
  localparam int unsigned MstatusTvm = 20;
  localparam int unsigned MstatusTw = 21;
  localparam int unsigned MstatusTsr = 22;

  // UXL = SXL = 2 (64-bit), fixed.
  localparam xlen_t MstatusFixed = 64'h0000_000A_0000_0000;
  // Fields written through mstatus: SIE MIE SPIE MPIE SPP MPP MPRV SUM MXR TVM TW TSR.
  localparam xlen_t MstatusWMask = 64'h0000_0000_007E_19AA;
  // Fields visible through sstatus: SIE SPIE SPP SUM MXR and UXL; written: all but UXL.
  localparam xlen_t SstatusRMask = 64'h0000_0003_000C_0122;
  localparam xlen_t SstatusWMask = 64'h0000_0000_000C_0122;

  // misa: MXL = 64, extensions A C I M S U.
  localparam xlen_t MisaValue = 64'h8000_0000_0014_1105;
  localparam xlen_t MarchidValue = 64'h0;
  localparam xlen_t MimpidValue = 64'h0;

  // CSR addresses of the registers only the CSR file decodes.
  localparam csr_addr_t CSR_SENVCFG = 12'h10A;
  localparam csr_addr_t CSR_STIMECMP = 12'h14D;
  localparam csr_addr_t CSR_MENVCFG = 12'h30A;
  localparam csr_addr_t CSR_PMPCFG0 = 12'h3A0;  // ..0x3AF, even numbers only on RV64
  localparam csr_addr_t CSR_PMPADDR0 = 12'h3B0;  // ..0x3EF
  localparam csr_addr_t CSR_MBUSERR = 12'h7C1;
  localparam csr_addr_t CSR_SCOUNTOVF = 12'hDA0;
  localparam csr_addr_t CSR_MCONFIGPTR = 12'hF15;
  localparam csr_addr_t CSR_TDATA1 = 12'h7A1;
  localparam csr_addr_t CSR_TDATA2 = 12'h7A2;
  localparam csr_addr_t CSR_TDATA3 = 12'h7A3;
  localparam csr_addr_t CSR_TINFO = 12'h7A4;
  localparam csr_addr_t CSR_DSCRATCH1 = 12'h7B3;

  // Interrupt bits of mip/mie (and causes): SSI 1, MSI 3, STI 5, MTI 7, SEI 9, MEI 11,
  // LCOFI 13 (Sscofpmf), bus error 24 (platform use, wh_pkg::IrqBusError).
  localparam int unsigned IrqBits = 25;
  typedef logic [IrqBits-1:0] irq_vec_t;
  localparam int unsigned IrqSsi = 1;
  localparam int unsigned IrqMsi = 3;
  localparam int unsigned IrqSti = 5;
  localparam int unsigned IrqMti = 7;
  localparam int unsigned IrqSei = 9;
  localparam int unsigned IrqMei = 11;
  localparam int unsigned IrqLcofi = 13;
  localparam irq_vec_t IrqMask = 25'h100_2AAA;  // mie: every implemented interrupt
  localparam irq_vec_t SIrqMask = 25'h000_2222;  // mideleg: SSI, STI, SEI, LCOFI
  localparam irq_vec_t MipWMask = 25'h000_2222;  // mip: SSIP, STIP (STCE = 0), SEIP, LCOFIP
  localparam irq_vec_t SipWMask = 25'h000_2002;  // sip: SSIP, LCOFIP (when delegated)

  // menvcfg (RV64) and senvcfg fields.
  localparam int unsigned EnvFiom = 0;
  localparam int unsigned EnvCbieLo = 4;
  localparam int unsigned EnvCbieHi = 5;
  localparam int unsigned EnvCbcfe = 6;
  localparam int unsigned EnvCbze = 7;
  localparam int unsigned EnvAdue = 61;
  localparam int unsigned EnvPbmte = 62;
  localparam int unsigned EnvStce = 63;
  localparam xlen_t SenvcfgWMask = xlen_t'((64'd1 << EnvFiom) | (64'd3 << EnvCbieLo) |
                                           (64'd1 << EnvCbcfe) | (64'd1 << EnvCbze));
  localparam xlen_t MenvcfgWMask = SenvcfgWMask | (64'd1 << EnvAdue) | (64'd1 << EnvPbmte) |
                                   (64'd1 << EnvStce);
  localparam logic [1:0] EnvCbieReserved = 2'b10;

  // mhpmevent (Sscofpmf): OF 63, MINH 62, SINH 61, UINH 60; VSINH and VUINH read 0.
  localparam int unsigned HpmeventOf = 63;
  localparam int unsigned HpmeventMinh = 62;
  localparam int unsigned HpmeventSinh = 61;
  localparam int unsigned HpmeventUinh = 60;
  localparam int unsigned HpmeventSelHi = 57;  // event selector: bits 57:0

  // PMP: pmpNcfg fields and the granularity G (grain 2^(G+2) bytes = 4 KiB).
  localparam int unsigned PmpG = 10;
  localparam int unsigned PmpAddrBits = 54;  // pmpaddr holds physical address bits 55:2
  localparam int unsigned PmpCfgR = 0;
  localparam int unsigned PmpCfgW = 1;
  localparam int unsigned PmpCfgALo = 3;
  localparam int unsigned PmpCfgAHi = 4;
  localparam int unsigned PmpCfgL = 7;
  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  // mbuserr: the first imprecise bus error.
  localparam int unsigned MbuserrValid = 63;
  localparam int unsigned MbuserrKindLo = 60;
  localparam int unsigned MbuserrKindHi = 61;

  // Delegable exceptions: all causes but instruction-address-misaligned (cannot occur with
  // RVC), ECALL from M-mode and the reserved ones.
  localparam logic [15:0] MedelegMask = 16'hB3FE;
  // mcounteren/scounteren bit of the time CSR (TM), which also gates stimecmp (Sstc).
  localparam int unsigned CounterTm = 1;
  // mcountinhibit: CY, IR and HPM3..31 (TM is read-only zero).
  localparam logic [31:0] InhibitMask = 32'hFFFF_FFFD;

  // menvcfg write: CBIE keeps its value when written with the reserved 10.
  function automatic xlen_t envcfg_write(logic [1:0] old_cbie, xlen_t val, xlen_t mask);
    xlen_t r;
    r = val & mask;
    if (r[EnvCbieHi:EnvCbieLo] == EnvCbieReserved) begin
      r[EnvCbieHi:EnvCbieLo] = old_cbie;
    end
    return r;
  endfunction

  // dcsr: debug version 4, prv = M at reset; writable ebreakm/s/u, stepie, stopcount,
  // stoptime, step, prv. mprven (bit 4) reads 0: mstatus.MPRV is ignored in debug mode; nmip
  // (bit 3) reads 0: the core has no non-maskable interrupt; ebreakvs/vu read 0.
  localparam logic [31:0] DcsrReset = 32'h4000_0003;
  localparam logic [31:0] DcsrWMask = 32'h0000_BE07;
  localparam int unsigned DcsrPrvLo = 0;
  localparam int unsigned DcsrPrvHi = 1;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrCauseLo = 6;
  localparam int unsigned DcsrCauseHi = 8;
  localparam int unsigned DcsrStoptime = 9;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;

  // dcsr.cause values of a debug-mode entry.
  typedef enum logic [2:0] {
    DBG_CAUSE_NONE      = 3'd0,
    DBG_CAUSE_EBREAK    = 3'd1,
    DBG_CAUSE_TRIGGER   = 3'd2,
    DBG_CAUSE_HALTREQ   = 3'd3,
    DBG_CAUSE_STEP      = 3'd4,
    DBG_CAUSE_RESETHALT = 3'd5
  } dbg_cause_e;

  // Debug-mode entry (halt request, EBREAK with dcsr.ebreakX, trigger, end of a single step)
  // and an EBREAK in debug mode jump to the debug ROM's halt entry in the debug module's
  // memory region; any other exception in debug mode jumps to its exception entry without
  // updating a CSR.
  localparam xlen_t DebugHaltAddr = xlen_t'(DebugBase) + xlen_t'(DebugHaltOffset);
  localparam xlen_t DebugExceptionAddr = xlen_t'(DebugBase) + xlen_t'(DebugExceptionOffset);

  // Trigger module: TriggerCount mcontrol6 triggers (tselect 0..TriggerCount-1) and one
  // icount trigger (tselect TriggerCount). tdata1 fields common to all types.
  localparam int unsigned TrigSelects = TriggerCount + 1;
  localparam int unsigned TselectWidth = $clog2(TrigSelects + 1);
  localparam int unsigned Tdata1TypeLo = 60;
  localparam int unsigned Tdata1TypeHi = 63;
  localparam int unsigned Tdata1Dmode = 59;
  localparam logic [3:0] TrigTypeIcount = 4'd3;
  localparam logic [3:0] TrigTypeMcontrol6 = 4'd6;
  localparam logic [3:0] TrigTypeDisabled = 4'd15;
  // mcontrol6 fields (hit0, hit1, uncertain, vs and vu read 0).
  localparam int unsigned Mc6Select = 21;
  localparam int unsigned Mc6SizeLo = 16;
  localparam int unsigned Mc6SizeHi = 18;
  localparam int unsigned Mc6ActionLo = 12;
  localparam int unsigned Mc6ActionHi = 15;
  localparam int unsigned Mc6Chain = 11;
  localparam int unsigned Mc6MatchLo = 7;
  localparam int unsigned Mc6MatchHi = 10;
  localparam int unsigned Mc6M = 6;
  localparam int unsigned Mc6S = 4;
  localparam int unsigned Mc6U = 3;
  localparam int unsigned Mc6Execute = 2;
  localparam int unsigned Mc6Store = 1;
  localparam int unsigned Mc6Load = 0;
  // icount fields (pending reads 0).
  localparam int unsigned IcountHit = 24;
  localparam int unsigned IcountCountLo = 10;
  localparam int unsigned IcountCountHi = 23;
  localparam int unsigned IcountCountWidth = IcountCountHi - IcountCountLo + 1;
  localparam int unsigned IcountM = 9;
  localparam int unsigned IcountS = 7;
  localparam int unsigned IcountU = 6;
  localparam int unsigned IcountActionLo = 0;
  localparam int unsigned IcountActionHi = 5;
  // tinfo.version 1: the trigger module of the specification's version 1.0 (mcontrol6).
  localparam int unsigned TinfoVersionLo = 24;
  localparam int unsigned TinfoVersionHi = 31;
  localparam logic [7:0] TinfoVersion = 8'd1;

  // The commit trace shows a debug-mode entry as an interrupt with cause
  // TraceDebugCause + dcsr.cause (17 EBREAK, 19 halt request, 20 step): causes no interrupt
  // of the core uses (1 to 13 and 24).
  localparam logic [4:0] TraceDebugCause = 5'd16;

  // satp: MODE in [63:60], Bare (0) or Sv39 (8); other modes leave satp unchanged.
  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam logic [3:0] SatpModeSv39 = 4'd8;

  // Cause of the highest-priority interrupt in p, the pending and enabled bits of one
  // privilege level: MEI, MSI, MTI, SEI, SSI, STI, LCOFI ("Machine Interrupt Registers"),
  // then the bus-error interrupt, below the standard ones.
  function automatic logic [4:0] irq_pick(irq_vec_t p);
    if (p[IrqMei]) return 5'(IrqMei);
    if (p[IrqMsi]) return 5'(IrqMsi);
    if (p[IrqMti]) return 5'(IrqMti);
    if (p[IrqSei]) return 5'(IrqSei);
    if (p[IrqSsi]) return 5'(IrqSsi);
    if (p[IrqSti]) return 5'(IrqSti);
    if (p[IrqLcofi]) return 5'(IrqLcofi);
    if (p[IrqBusError]) return 5'(IrqBusError);
    return 5'd0;
  endfunction

  // MPP written with the reserved value 2 becomes U.
  function automatic xlen_t mstatus_write(xlen_t old, xlen_t val, xlen_t mask);
    xlen_t r;
    r = (old & ~mask) | (val & mask);
    if (r[MstatusMppHi:MstatusMppLo] == 2'b10) begin
      r[MstatusMppHi:MstatusMppLo] = 2'b00;
    end
    return (r & MstatusWMask) | MstatusFixed;
  endfunction

  // dcsr.prv written with the reserved value 2 becomes U.
  function automatic logic [31:0] dcsr_write(logic [31:0] old, logic [31:0] val);
    logic [31:0] r;
    r = (old & ~DcsrWMask) | (val & DcsrWMask);
    if (r[DcsrPrvHi:DcsrPrvLo] == 2'b10) begin
      r[DcsrPrvHi:DcsrPrvLo] = 2'b00;
    end
    return r;
  endfunction

endpackage
