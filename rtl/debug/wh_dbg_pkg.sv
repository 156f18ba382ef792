// Debug unit definitions (RISC-V External Debug Support 0.13.2): the JTAG instruction codes
// and data-register fields of the debug transport module, the debug module's DMI register
// addresses and fields, the layout of the debug memory region and the instruction encodings
// the abstract-command program is built from.
package wh_dbg_pkg;

  import wh_cfg_pkg::*;

  // ---------------------------------------------------------------------------------------
  // JTAG debug transport module ("Debug Transport Module")
  // ---------------------------------------------------------------------------------------
  localparam int unsigned JtagIrWidth = 5;
  localparam logic [JtagIrWidth-1:0] IrIdcode = 5'h01;
  localparam logic [JtagIrWidth-1:0] IrDtmcs = 5'h10;
  localparam logic [JtagIrWidth-1:0] IrDmi = 5'h11;
  localparam logic [JtagIrWidth-1:0] IrBypass = 5'h1f;

  localparam logic [3:0] DtmVersion = 4'd1;  // dtmcs.version: 0.13 and 1.0
  localparam logic [2:0] DtmIdleHint = 3'd3;  // dtmcs.idle: Run-Test/Idle cycles to use
  localparam int unsigned DmiOpWidth = 2;
  localparam int unsigned DmiWidth = DmiAddrWidth + 32 + DmiOpWidth;  // dmi register

  // dtmcs fields
  localparam int unsigned DtmcsDmihardreset = 17;
  localparam int unsigned DtmcsDmireset = 16;

  // DMI operations (request) and results (response, dmi.op on capture, dtmcs.dmistat)
  localparam logic [1:0] DmiOpNop = 2'd0;
  localparam logic [1:0] DmiOpRead = 2'd1;
  localparam logic [1:0] DmiOpWrite = 2'd2;
  localparam logic [1:0] DmiRespSuccess = 2'd0;
  localparam logic [1:0] DmiRespFailed = 2'd2;
  localparam logic [1:0] DmiRespBusy = 2'd3;

  // DMI request and response records crossing between the JTAG and core clock domains
  typedef struct packed {
    logic [DmiAddrWidth-1:0] addr;
    logic [31:0]             data;
    logic [1:0]              op;
  } dmi_req_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  op;
  } dmi_resp_t;

  // ---------------------------------------------------------------------------------------
  // Debug module registers ("Debug Module", register addresses on the DMI)
  // ---------------------------------------------------------------------------------------
  typedef logic [DmiAddrWidth-1:0] dm_addr_t;
  localparam dm_addr_t DmData0 = 7'h04;
  localparam dm_addr_t DmData1 = 7'h05;
  localparam dm_addr_t DmDmcontrol = 7'h10;
  localparam dm_addr_t DmDmstatus = 7'h11;
  localparam dm_addr_t DmHartinfo = 7'h12;
  localparam dm_addr_t DmAbstractcs = 7'h16;
  localparam dm_addr_t DmCommand = 7'h17;
  localparam dm_addr_t DmAbstractauto = 7'h18;
  localparam dm_addr_t DmProgbuf0 = 7'h20;
  localparam dm_addr_t DmProgbuf7 = 7'h27;
  localparam dm_addr_t DmSbcs = 7'h38;
  localparam dm_addr_t DmSbaddress0 = 7'h39;
  localparam dm_addr_t DmSbaddress1 = 7'h3a;
  localparam dm_addr_t DmSbdata0 = 7'h3c;
  localparam dm_addr_t DmSbdata1 = 7'h3d;
  localparam dm_addr_t DmHaltsum0 = 7'h40;

  // dmcontrol fields
  localparam int unsigned DmcHaltreq = 31;
  localparam int unsigned DmcResumereq = 30;
  localparam int unsigned DmcAckhavereset = 28;
  localparam int unsigned DmcHartselLoHi = 25;
  localparam int unsigned DmcHartselLoLo = 16;
  localparam int unsigned DmcSetresethaltreq = 3;
  localparam int unsigned DmcClrresethaltreq = 2;
  localparam int unsigned DmcNdmreset = 1;
  localparam int unsigned DmcDmactive = 0;
  localparam int unsigned HartselWidth = DmcHartselLoHi - DmcHartselLoLo + 1;

  localparam logic [3:0] DmVersion = 4'd2;  // dmstatus.version: 0.13
  localparam logic [3:0] DmNscratch = 4'd1;  // hartinfo.nscratch: dscratch0 (dscratch1: ROM)

  // abstractcs.cmderr
  typedef enum logic [2:0] {
    CMDERR_NONE        = 3'd0,
    CMDERR_BUSY        = 3'd1,
    CMDERR_UNSUPPORTED = 3'd2,
    CMDERR_EXCEPTION   = 3'd3,
    CMDERR_HALTRESUME  = 3'd4,
    CMDERR_BUS         = 3'd5,
    CMDERR_OTHER       = 3'd7
  } cmderr_e;

  // command: Access Register fields
  localparam logic [7:0] CmdAccessRegister = 8'd0;
  typedef struct packed {
    logic [7:0]  cmdtype;
    logic        reserved23;
    logic [2:0]  aarsize;
    logic        aarpostincrement;
    logic        postexec;
    logic        transfer;
    logic        write;
    logic [15:0] regno;
  } dm_command_t;

  localparam logic [2:0] AarSize32 = 3'd2;
  localparam logic [2:0] AarSize64 = 3'd3;
  localparam logic [15:0] RegnoGprBase = 16'h1000;  // 0x1000..0x101f: x0..x31
  localparam logic [15:0] RegnoCsrLast = 16'h0fff;  // 0x0000..0x0fff: the CSRs

  // sbcs fields
  localparam logic [2:0] SbVersion = 3'd1;
  localparam int unsigned SbcsBusyerror = 22;
  localparam int unsigned SbcsReadonaddr = 20;
  localparam int unsigned SbcsAccessHi = 19;
  localparam int unsigned SbcsAccessLo = 17;
  localparam int unsigned SbcsAutoincrement = 16;
  localparam int unsigned SbcsReadondata = 15;
  localparam int unsigned SbcsErrorHi = 14;
  localparam int unsigned SbcsErrorLo = 12;

  // sbcs.sberror
  typedef enum logic [2:0] {
    SBERR_NONE    = 3'd0,
    SBERR_TIMEOUT = 3'd1,
    SBERR_ADDRESS = 3'd2,
    SBERR_ALIGN   = 3'd3,
    SBERR_SIZE    = 3'd4,
    SBERR_OTHER   = 3'd7
  } sberror_e;

  // ---------------------------------------------------------------------------------------
  // Debug memory region: offsets from DebugBase (4 KiB aligned, anywhere in the device
  // region). The debug ROM and the abstract-command program reach it base-relative: auipc
  // gives a register the region's address, after the register's own value has been moved to
  // dscratch0 (hartinfo.nscratch 1: dscratch1 is the debug ROM's).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DmOffsetWidth = 12;  // 4 KiB region
  typedef logic [DmOffsetWidth-1:0] dm_offset_t;
  localparam dm_offset_t DmemHalted = 12'h100;  // hart writes: in the park loop (every turn)
  localparam dm_offset_t DmemGoing = 12'h104;  // hart writes: took the go request
  localparam dm_offset_t DmemResuming = 12'h108;  // hart writes: took the resume request
  localparam dm_offset_t DmemException = 12'h10c;  // hart writes: exception in debug mode
  localparam dm_offset_t DmemFlags = 12'h200;  // hart reads: bit 0 go, bit 1 resume
  localparam dm_offset_t DmemAbstract = 12'h330;  // abstract-command program, 12 words
  localparam dm_offset_t DmemProgbuf = 12'h360;  // program buffer, 8 words
  localparam dm_offset_t DmemImpebreak = 12'h380;  // EBREAK after the program buffer
  localparam dm_offset_t DmemData0 = 12'h388;  // data0, data1
  localparam dm_offset_t DmemRom = 12'h800;  // debug ROM, 32 words

  // The address lies in the debug memory region (served inside the IP, never on AXI)
  function automatic logic in_debug_region(logic [PAddrWidth-1:0] addr);
    return (addr & ~(DebugSize - 1)) == DebugBase;
  endfunction

  localparam int unsigned FlagGo = 0;
  localparam int unsigned FlagResume = 1;
  localparam int unsigned AbstractWords = 12;
  localparam int unsigned RomWords = 32;
  localparam int unsigned RomBeats = RomWords / 4;
  localparam int unsigned RomBeatWidth = $clog2(RomBeats);
  localparam int unsigned AbstractBeats = AbstractWords / 4;

  // hartinfo.dataaccess: the data registers are shadowed at an address a debugger's program
  // buffer reaches relative to x0 (a signed 12-bit offset), which holds at DebugBase 0 only.
  localparam logic DmDataAccess = (DebugBase == '0);

  // Beat (16-byte) index of a region offset
  localparam int unsigned BeatIdxWidth = DmOffsetWidth - 4;
  typedef logic [BeatIdxWidth-1:0] dm_beat_t;

  // ---------------------------------------------------------------------------------------
  // Instruction encodings of the abstract-command program (RV64I, Zicsr)
  // ---------------------------------------------------------------------------------------
  localparam logic [31:0] InstrNop = 32'h0000_0013;  // addi x0, x0, 0
  localparam logic [31:0] InstrEbreak = 32'h0010_0073;  // ebreak
  localparam logic [4:0] RegS0 = 5'd8;
  localparam logic [4:0] RegS1 = 5'd9;
  localparam logic [2:0] Funct3Word = 3'b010;  // lw, sw
  localparam logic [2:0] Funct3Double = 3'b011;  // ld, sd
  localparam logic [6:0] OpcodeLoad = 7'b0000011;
  localparam logic [6:0] OpcodeStore = 7'b0100011;
  localparam logic [6:0] OpcodeAuipc = 7'b0010111;
  localparam logic [6:0] OpcodeSystem = 7'b1110011;
  localparam logic [2:0] Funct3Csrrw = 3'b001;
  localparam logic [2:0] Funct3Csrrs = 3'b010;
  localparam logic [2:0] Funct3Csrrwi = 3'b101;
  localparam logic [11:0] CsrDscratch0 = 12'h7b2;
  localparam logic [11:0] CsrDscratch1 = 12'h7b3;

  // rd <- mem[rs1 + offset] (lw or ld)
  function automatic logic [31:0] instr_load(logic [2:0] funct3, logic [4:0] rd, logic [4:0] rs1,
                                             logic [11:0] offset);
    return {offset, rs1, funct3, rd, OpcodeLoad};
  endfunction

  // mem[rs1 + offset] <- rs2 (sw or sd)
  function automatic logic [31:0] instr_store(logic [2:0] funct3, logic [4:0] rs2, logic [4:0] rs1,
                                              logic [11:0] offset);
    return {offset[11:5], rs2, rs1, funct3, offset[4:0], OpcodeStore};
  endfunction

  // auipc rd, 0 (rd <- the instruction's own address)
  function automatic logic [31:0] instr_auipc(logic [4:0] rd);
    return {20'd0, rd, OpcodeAuipc};
  endfunction

  // csrrs rd, csr, x0 (csrr)
  function automatic logic [31:0] instr_csrr(logic [11:0] csr, logic [4:0] rd);
    return {csr, 5'd0, Funct3Csrrs, rd, OpcodeSystem};
  endfunction

  // csrrw x0, csr, rs1 (csrw)
  function automatic logic [31:0] instr_csrw(logic [11:0] csr, logic [4:0] rs1);
    return {csr, rs1, Funct3Csrrw, 5'd0, OpcodeSystem};
  endfunction

  // csrrwi x0, csr, uimm (csrwi)
  function automatic logic [31:0] instr_csrwi(logic [11:0] csr, logic [4:0] uimm);
    return {csr, uimm, Funct3Csrrwi, 5'd0, OpcodeSystem};
  endfunction

endpackage
