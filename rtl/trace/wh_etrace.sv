// Instruction trace ingress port of "Efficient Trace for RISC-V" ("Instruction Trace
// Interface", multiple retirement per block): CommitWidth blocks a cycle, block 0 the oldest.
// Each block is a run of instructions retired in the same cycle that ends with the first
// instruction of nonzero itype (a branch, a jump, an xRET) or, for the newest block, with the
// last retirement or a trap; its itype is the type of its last instruction, or exception or
// interrupt when a trap follows it. iretire counts halfwords, ilastsize gives the size of the
// last instruction, iaddr the address of the first (of the trapping instruction when the trap
// block retires nothing). cause, tval, priv and context (satp.ASID) are one per cycle.
// Debug mode: priv 4; a debug-mode entry is an interrupt with cause 16 + dcsr.cause (as on
// the commit trace), DRET an xRET. An idle cycle has iretire = 0 and itype = 0 everywhere.
// Latency: from the commit trace register (two cycles after the commit decision) to the
// port's registers, so the port shows in C+3 what retired in C. No handshake (the port
// cannot stall).
module wh_etrace
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_etrace_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_i,
    // Commit trace register of the ROB, and the state it was sampled with
           wh_trace_if.monitor                                        trace_i,
    input  logic               [ContextWidth-1:0]                     asid_i,        // satp.ASID
    input  logic                                                      debug_mode_i,
    // Ingress port, registered
    output logic               [ CommitWidth-1:0][    ItypeWidth-1:0] itype_o,
    output logic               [ CommitWidth-1:0][  IretireWidth-1:0] iretire_o,
    output logic               [ CommitWidth-1:0][IlastsizeWidth-1:0] ilastsize_o,
    output logic               [ CommitWidth-1:0][    IaddrWidth-1:0] iaddr_o,
    output logic               [ EcauseWidth-1:0]                     cause_o,
    output logic               [  IaddrWidth-1:0]                     tval_o,
    output logic               [   PrivWidth-1:0]                     priv_o,
    output logic               [ContextWidth-1:0]                     context_o
);

  localparam int unsigned Slots = CommitWidth;
  localparam int unsigned BlkWidth = $clog2(Slots + 1);
  localparam logic [31:0] EncMret = 32'h3020_0073;
  localparam logic [31:0] EncSret = 32'h1020_0073;
  localparam logic [31:0] EncDret = 32'h7b20_0073;
  localparam logic [6:0] OpcJal = 7'b110_1111;
  localparam logic [6:0] OpcJalr = 7'b110_0111;

  if (2 * Slots >= (1 << IretireWidth)) begin : gen_iretire_check
    $error("wh_etrace: iretire cannot count the halfwords of CommitWidth instructions");
  end
  if (Slots > 4) begin : gen_slots_check
    $error("wh_etrace: the commit trace carries at most four slots");
  end

  // ------------------------------------------------------------------------------------
  // State aligned with the commit trace register: sampled in the commit decision's cycle
  // (asid_d1, debug_d1), and again when the trace register loads from the commit broadcast
  // one cycle later, so a satp write retires with the old ASID and DRET in debug mode.
  // ------------------------------------------------------------------------------------
  logic [ContextWidth-1:0] asid_d1;
  logic [ContextWidth-1:0] asid_q;
  logic                    debug_d1;
  logic                    debug_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      debug_d1 <= 1'b0;
      debug_q  <= 1'b0;
    end else begin
      debug_d1 <= debug_mode_i;
      debug_q  <= debug_d1;
    end
  end

  always_ff @(posedge clk_i) begin
    asid_d1 <= asid_i;
    asid_q  <= asid_d1;
  end

  // ------------------------------------------------------------------------------------
  // Instruction type of each retired slot
  // ------------------------------------------------------------------------------------
  function automatic logic is_link(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  // JAL rd after the jump classification of the specification.
  function automatic itype_e jal_type(logic [4:0] rd);
    if (is_link(rd)) return ITYPE_INF_CALL;
    if (rd == 5'd0) return ITYPE_INF_JUMP;
    return ITYPE_OTHER_INF;
  endfunction

  // JALR rd, rs1 after the jump classification of the specification. With rs1 = x0 the
  // target is the immediate alone: the jump is inferable and typed as a JAL.
  function automatic itype_e jalr_type(logic [4:0] rd, logic [4:0] rs1);
    if (rs1 == 5'd0) return jal_type(rd);
    if (is_link(rd) && is_link(rs1) && (rd != rs1)) return ITYPE_COROUTINE_SWAP;
    if (is_link(rd)) return ITYPE_UNINF_CALL;
    if (is_link(rs1)) return ITYPE_RETURN;
    if (rd == 5'd0) return ITYPE_UNINF_JUMP;
    return ITYPE_OTHER_UNINF;
  endfunction

  // Conditional branches come typed from the ROB (taken or not); jumps and returns are
  // classified from the encoding: C.J is JAL x0, C.JR JALR x0, C.JALR JALR x1.
  function automatic itype_e slot_type(logic [31:0] instr, logic rvc, logic [3:0] rob_itype);
    logic [4:0] c_rs1;
    logic [4:0] c_rs2;
    c_rs1 = instr[11:7];
    c_rs2 = instr[6:2];
    if (rob_itype != 4'd0) return itype_e'(rob_itype);
    if (rvc) begin
      if ((instr[1:0] == 2'b01) && (instr[15:13] == 3'b101)) return jal_type(5'd0);
      if ((instr[1:0] == 2'b10) && (instr[15:13] == 3'b100) && (c_rs2 == 5'd0) &&
          (c_rs1 != 5'd0)) begin
        return instr[12] ? jalr_type(5'd1, c_rs1) : jalr_type(5'd0, c_rs1);
      end
      return ITYPE_NONE;
    end
    if (instr[6:0] == OpcJal) return jal_type(instr[11:7]);
    if ((instr[6:0] == OpcJalr) && (instr[14:12] == 3'b000)) begin
      return jalr_type(instr[11:7], instr[19:15]);
    end
    if (instr inside {EncMret, EncSret, EncDret}) return ITYPE_TRAP_RETURN;
    return ITYPE_NONE;
  endfunction

  itype_e [   Slots-1:0]               s_type;
  logic   [   Slots-1:0]               s_special;
  logic   [   Slots-1:0][BlkWidth-1:0] s_block;  // block of each slot
  logic   [BlkWidth-1:0]               n_special;

  always_comb begin
    n_special = '0;
    for (int j = 0; j < Slots; j++) begin
      s_type[j]    = slot_type(trace_i.slot_instr[j], trace_i.slot_rvc[j], trace_i.slot_itype[j]);
      s_special[j] = trace_i.valid && trace_i.slot_valid[j] && (s_type[j] != ITYPE_NONE);
      s_block[j]   = n_special;
      n_special    = n_special + BlkWidth'(s_special[j]);
    end
  end

  // ------------------------------------------------------------------------------------
  // Blocks: members, halfwords, first and last member
  // ------------------------------------------------------------------------------------
  logic   [Slots-1:0][  IretireWidth-1:0] b_iretire;
  logic   [Slots-1:0][IlastsizeWidth-1:0] b_lastsize;
  xlen_t  [Slots-1:0]                     b_iaddr;
  itype_e [Slots-1:0]                     b_itype;

  always_comb begin
    for (int b = 0; b < Slots; b++) begin
      logic seen;
      seen          = 1'b0;
      b_iretire[b]  = '0;
      b_lastsize[b] = '0;
      b_iaddr[b]    = trace_i.trap_pc;
      b_itype[b]    = ITYPE_NONE;
      for (int j = 0; j < Slots; j++) begin
        if (trace_i.valid && trace_i.slot_valid[j] && (s_block[j] == BlkWidth'(b))) begin
          if (!seen) b_iaddr[b] = trace_i.slot_pc[j];
          seen          = 1'b1;
          b_iretire[b]  = b_iretire[b] + (trace_i.slot_rvc[j] ? 4'd1 : 4'd2);
          b_lastsize[b] = !trace_i.slot_rvc[j];
          b_itype[b]    = s_type[j];
        end
      end
      // A trap follows the newest block; the ROB takes traps only with no special
      // instruction retiring in the same cycle, so that block exists.
      if (trace_i.valid && trace_i.trap && (n_special == BlkWidth'(b))) begin
        b_itype[b] = trace_i.interrupt ? ITYPE_INTERRUPT : ITYPE_EXCEPTION;
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Port registers: block types and sizes reset (an idle cycle is all zero), addresses and
  // the per-cycle fields loaded with the retirement or trap they describe.
  // ------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      itype_o   <= '0;
      iretire_o <= '0;
    end else begin
      for (int b = 0; b < Slots; b++) begin
        itype_o[b]   <= b_itype[b];
        iretire_o[b] <= b_iretire[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (trace_i.valid) begin
      for (int b = 0; b < Slots; b++) begin
        ilastsize_o[b] <= b_lastsize[b];
        iaddr_o[b]     <= b_iaddr[b];
      end
      cause_o   <= trace_i.cause;
      tval_o    <= trace_i.tval;
      priv_o    <= debug_q ? PrivDebug : {1'b0, trace_i.priv};
      context_o <= asid_q;
    end
  end

endmodule
