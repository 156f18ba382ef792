// CSR field positions, write masks and fixed values of the CSR file.
package wh_csr_pkg;

  import wh_pkg::*;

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

  // Interrupt bits: SSIP 1, MSIP 3, STIP 5, MTIP 7, SEIP 9, MEIP 11.
  localparam logic [11:0] IrqMask = 12'hAAA;
  localparam logic [11:0] SIrqMask = 12'h222;  // supervisor interrupts: delegable
  localparam logic [11:0] SipWMask = 12'h002;  // SSIP, written through sip
  // Delegable exceptions: all causes but instruction-address-misaligned (cannot occur with
  // RVC), ECALL from M-mode and the reserved ones.
  localparam logic [15:0] MedelegMask = 16'hB3FE;
  // mcountinhibit: CY, IR and HPM3..31 (TM is read-only zero).
  localparam logic [31:0] InhibitMask = 32'hFFFF_FFFD;

  // dcsr: debug version 4, prv = M at reset; writable ebreakm/s/u, stepie, stopcount,
  // stoptime, step, prv. mprven (bit 4) reads 0: mstatus.MPRV is ignored in debug mode.
  localparam logic [31:0] DcsrReset = 32'h4000_0003;
  localparam logic [31:0] DcsrWMask = 32'h0000_BE07;
  localparam int unsigned DcsrPrvLo = 0;
  localparam int unsigned DcsrPrvHi = 1;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrCauseLo = 6;
  localparam int unsigned DcsrCauseHi = 8;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;

  // dcsr.cause values of a debug-mode entry.
  typedef enum logic [2:0] {
    DBG_CAUSE_NONE    = 3'd0,
    DBG_CAUSE_EBREAK  = 3'd1,
    DBG_CAUSE_HALTREQ = 3'd3,
    DBG_CAUSE_STEP    = 3'd4
  } dbg_cause_e;

  // The core has no debug module: debug-mode entry (halt request, EBREAK with dcsr.ebreakX,
  // end of a single step) and an EBREAK in debug mode jump to the debug program at
  // DebugHaltAddr, in main memory; any other exception in debug mode jumps to
  // DebugExceptionAddr without updating a CSR.
  localparam xlen_t DebugHaltAddr = 64'h0000_0000_8FFF_E000;
  localparam xlen_t DebugExceptionAddr = 64'h0000_0000_8FFF_E008;

  // The commit trace shows a debug-mode entry as an interrupt with cause
  // TraceDebugCause + dcsr.cause (17 EBREAK, 19 halt request, 20 step): above every
  // interrupt cause the core implements.
  localparam logic [4:0] TraceDebugCause = 5'd16;

  // satp: MODE in [63:60], Bare (0) or Sv39 (8); other modes leave satp unchanged.
  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam logic [3:0] SatpModeSv39 = 4'd8;

  // Cause of the highest-priority bit of p, the pending bits in priority order
  // {MEI, MSI, MTI, SEI, SSI, STI}.
  function automatic logic [4:0] irq_pick(logic [5:0] p);
    if (p[5]) return 5'd11;
    if (p[4]) return 5'd3;
    if (p[3]) return 5'd7;
    if (p[2]) return 5'd9;
    if (p[1]) return 5'd1;
    if (p[0]) return 5'd5;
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
