// Debug module registers and run control for one hart ("Debug Module"): dmcontrol,
// dmstatus, hartinfo, abstractcs, command (Access Register), abstractauto, data0..1,
// progbuf0..7 and haltsum0; the halt, resume and abstract-command handshakes with the debug
// ROM; the abstract-command program the hart executes.
// Run control: halt_req_o is haltreq (or a pending halt on reset) as a level; the hart is
// halted from its HALTED write to its RESUMING write. resumereq sets the resume flag, which
// the ROM takes (RESUMING: resumeack). A command that passes its checks sets busy and the
// go flag; the ROM takes go (GOING), runs FENCE.I and the program at 0x330 (and the program
// buffer after it with postexec) and returns through EBREAK to the park loop, whose first
// HALTED write after GOING ends the command (EXCEPTION before it sets cmderr 3). The park
// loop writes HALTED on every turn, so halted is set again after a dmactive reset.
// Halt on reset: with resethaltreq set, a reset of the hart leaves a halt request with
// reset_halt_o set, held until the hart reports the halt.
// Latency: a register access is answered in its cycle (rdata_o combinational), its effect
// at the clock edge. Resets: rst_i resets dmactive; every other register is reset by rst_i
// or dmactive = 0.
module wh_dm_regs
  import wh_cfg_pkg::*;
  import wh_dbg_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_i,
    // Register access from the DMI (one per cycle)
    input  logic                               acc_valid_i,
    input  logic                               acc_write_i,
    input  dm_addr_t                           acc_addr_i,
    input  logic     [             31:0]       acc_wdata_i,
    output logic     [             31:0]       acc_rdata_o,
    // Debug module reset (rst_i or dmactive = 0) and ndmreset
    output logic                               dm_rst_o,
    output logic                               ndmreset_o,
    // Hart state and requests
    input  logic                               hart_in_reset_i,
    output logic                               halt_req_o,
    output logic                               reset_halt_o,
    // Debug ROM events and data writes, from the debug memory
    input  logic                               halted_i,
    input  logic                               going_i,
    input  logic                               resuming_i,
    input  logic                               exception_i,
    input  logic     [              7:0]       data_we_i,
    input  logic     [             63:0]       data_wdata_i,
    // Contents of the debug memory
    output logic                               flag_go_o,
    output logic                               flag_resume_o,
    output logic     [AbstractWords-1:0][31:0] abstract_o,
    output logic     [              7:0][31:0] progbuf_o,
    output logic     [              1:0][31:0] data_o
);

  // hartinfo.dataaddr (relative to x0) and datasize: given only where x0 reaches the data
  // registers (DmDataAccess)
  localparam logic [11:0] DataAddr = DmDataAccess ? DmemData0 : 12'h000;
  localparam logic [3:0] DataSize = DmDataAccess ? 4'(DmDataWords) : 4'd0;

  logic                                 dmactive_q;
  logic                                 dm_rst;
  // dmcontrol state
  logic                                 haltreq_q;
  logic                                 ndmreset_q;
  logic                                 resethaltreq_q;
  logic        [HartselWidth-1:0]       hartsel_q;
  // Hart state as the debug module sees it
  logic                                 havereset_q;
  logic                                 resumeack_q;
  logic                                 halted_q;
  logic                                 go_q;
  logic                                 resume_q;
  logic                                 reset_halt_q;
  // Abstract commands
  logic                                 busy_q;
  cmderr_e                              cmderr_q;
  dm_command_t                          command_q;  // the command register
  dm_command_t                          exec_q;  // the command being executed
  logic        [             1:0]       autoexecdata_q;
  logic        [             7:0]       autoexecprogbuf_q;
  logic        [             1:0][31:0] data_q;
  logic        [             7:0][31:0] progbuf_q;

  logic                                 sel;  // the selected hart (hartsel 0) exists
  logic                                 sel_halted;
  logic                                 sel_running;
  logic                                 sel_unavail;
  logic                                 wr;
  logic                                 wr_dmcontrol;
  logic                                 acc_data;
  logic                                 acc_progbuf;
  logic        [             0:0]       data_idx;
  logic        [             2:0]       progbuf_idx;
  logic                                 autoexec;
  logic                                 cmd_write;
  logic                                 cmd_start;
  dm_command_t                          cmd_new;
  cmderr_e                              cmd_check;
  logic                                 cmd_done;
  logic                                 busy_err;
  logic        [HartselWidth-1:0]       wr_hartsel;

  // ---------------------------------------------------------------------------------------
  // dmactive and the debug module reset
  // ---------------------------------------------------------------------------------------
  assign wr = acc_valid_i && acc_write_i;
  assign wr_dmcontrol = wr && (acc_addr_i == DmDmcontrol);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      dmactive_q <= 1'b0;
    end else if (wr_dmcontrol) begin
      dmactive_q <= acc_wdata_i[DmcDmactive];
    end
  end

  assign dm_rst      = rst_i || !dmactive_q;
  assign dm_rst_o    = dm_rst;

  // ---------------------------------------------------------------------------------------
  // Status of the selected hart (one hart: hartsel 0)
  // ---------------------------------------------------------------------------------------
  assign sel         = (hartsel_q == '0);
  assign sel_unavail = sel && hart_in_reset_i;
  assign sel_halted  = sel && !hart_in_reset_i && halted_q;
  assign sel_running = sel && !hart_in_reset_i && !halted_q;

  always_comb begin
    acc_rdata_o = '0;
    unique case (acc_addr_i)
      DmData0: acc_rdata_o = data_q[0];
      DmData1: acc_rdata_o = data_q[1];
      DmDmcontrol: begin
        acc_rdata_o[DmcHaltreq] = haltreq_q;
        acc_rdata_o[DmcHartselLoHi:DmcHartselLoLo] = hartsel_q;
        acc_rdata_o[DmcNdmreset] = ndmreset_q;
        acc_rdata_o[DmcDmactive] = dmactive_q;
      end
      DmDmstatus: begin
        acc_rdata_o[22]  = 1'b1;  // impebreak
        acc_rdata_o[19]  = sel && havereset_q;  // allhavereset
        acc_rdata_o[18]  = sel && havereset_q;  // anyhavereset
        acc_rdata_o[17]  = sel && resumeack_q;  // allresumeack
        acc_rdata_o[16]  = sel && resumeack_q;  // anyresumeack
        acc_rdata_o[15]  = !sel;  // allnonexistent
        acc_rdata_o[14]  = !sel;  // anynonexistent
        acc_rdata_o[13]  = sel_unavail;  // allunavail
        acc_rdata_o[12]  = sel_unavail;  // anyunavail
        acc_rdata_o[11]  = sel_running;  // allrunning
        acc_rdata_o[10]  = sel_running;  // anyrunning
        acc_rdata_o[9]   = sel_halted;  // allhalted
        acc_rdata_o[8]   = sel_halted;  // anyhalted
        acc_rdata_o[7]   = 1'b1;  // authenticated
        acc_rdata_o[5]   = 1'b1;  // hasresethaltreq
        acc_rdata_o[3:0] = DmVersion;
      end
      DmHartinfo: begin
        acc_rdata_o[23:20] = DmNscratch;
        acc_rdata_o[16] = DmDataAccess;  // dataaccess: data registers in memory
        acc_rdata_o[15:12] = DataSize;  // datasize
        acc_rdata_o[11:0] = DataAddr;
      end
      DmAbstractcs: begin
        acc_rdata_o[28:24] = 5'd8;  // progbufsize
        acc_rdata_o[12] = busy_q;
        acc_rdata_o[10:8] = cmderr_q;
        acc_rdata_o[3:0] = 4'd2;  // datacount
      end
      DmCommand: acc_rdata_o = command_q;
      DmAbstractauto: begin
        acc_rdata_o[23:16] = autoexecprogbuf_q;
        acc_rdata_o[1:0]   = autoexecdata_q;
      end
      DmHaltsum0: acc_rdata_o[0] = (hartsel_q[HartselWidth-1:5] == '0) && halted_q;
      default: begin
        if (acc_addr_i[DmiAddrWidth-1:3] == DmProgbuf0[DmiAddrWidth-1:3]) begin
          acc_rdata_o = progbuf_q[acc_addr_i[2:0]];
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Abstract command start: a write of command, or an access to data or progbuf with its
  // autoexec bit
  // ---------------------------------------------------------------------------------------
  assign acc_data = acc_valid_i && (acc_addr_i inside {DmData0, DmData1});
  assign acc_progbuf = acc_valid_i && (acc_addr_i[DmiAddrWidth-1:3] ==
                                       DmProgbuf0[DmiAddrWidth-1:3]);
  assign data_idx = acc_addr_i[0:0];
  assign progbuf_idx = acc_addr_i[2:0];
  // Accesses while busy are refused with cmderr 1 (busy)
  assign busy_err = busy_q && (acc_data || acc_progbuf ||
                               (wr && (acc_addr_i inside {DmCommand, DmAbstractcs,
                                                          DmAbstractauto})));
  assign autoexec = !busy_q && ((acc_data && autoexecdata_q[data_idx]) ||
                                (acc_progbuf && autoexecprogbuf_q[progbuf_idx]));
  assign cmd_write = wr && (acc_addr_i == DmCommand) && !busy_q;
  assign cmd_new = cmd_write ? dm_command_t'(acc_wdata_i) : command_q;
  assign cmd_start = (cmd_write || autoexec) && (cmderr_q == CMDERR_NONE);

  always_comb begin
    cmd_check = CMDERR_NONE;
    if (cmd_new.cmdtype != CmdAccessRegister) begin
      cmd_check = CMDERR_UNSUPPORTED;
    end else if (cmd_new.transfer && !(cmd_new.aarsize inside {AarSize32, AarSize64})) begin
      cmd_check = CMDERR_UNSUPPORTED;
    end else if (cmd_new.transfer && (cmd_new.regno > RegnoCsrLast) &&
                 (cmd_new.regno[15:5] != RegnoGprBase[15:5])) begin
      cmd_check = CMDERR_UNSUPPORTED;
    end else if (!sel_halted || resume_q) begin
      // A halted hart with a resume request pending is no longer available for commands.
      cmd_check = CMDERR_HALTRESUME;
    end
  end

  // The hart is back in the park loop after the command's GOING
  assign cmd_done = halted_i && busy_q && !go_q;

  always_ff @(posedge clk_i) begin
    if (dm_rst) begin
      busy_q    <= 1'b0;
      cmderr_q  <= CMDERR_NONE;
      command_q <= '0;
      exec_q    <= '0;
      go_q      <= 1'b0;
    end else begin
      if (wr && (acc_addr_i == DmAbstractcs) && !busy_q) begin
        cmderr_q <= cmderr_e'(cmderr_q & ~acc_wdata_i[10:8]);
      end
      if (busy_err && (cmderr_q == CMDERR_NONE)) begin
        cmderr_q <= CMDERR_BUSY;
      end
      if (cmd_write && (cmderr_q == CMDERR_NONE)) begin
        command_q <= dm_command_t'(acc_wdata_i);
      end
      if (cmd_start && (cmd_check != CMDERR_NONE)) begin
        cmderr_q <= cmd_check;
      end
      if (cmd_start && (cmd_check == CMDERR_NONE)) begin
        busy_q <= 1'b1;
        go_q   <= 1'b1;
        exec_q <= cmd_new;
      end
      if (going_i) begin
        go_q <= 1'b0;
      end
      if (exception_i && busy_q && (cmderr_q == CMDERR_NONE)) begin
        cmderr_q <= CMDERR_EXCEPTION;
      end
      if (cmd_done) begin
        busy_q <= 1'b0;
        if (exec_q.transfer && exec_q.aarpostincrement && !exception_i &&
            (cmderr_q == CMDERR_NONE)) begin
          command_q.regno <= exec_q.regno + 1'b1;
        end
      end
      if (hart_in_reset_i) begin
        busy_q <= 1'b0;
        go_q   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // dmcontrol, abstractauto
  // ---------------------------------------------------------------------------------------
  assign wr_hartsel = acc_wdata_i[DmcHartselLoHi:DmcHartselLoLo];

  always_ff @(posedge clk_i) begin
    if (dm_rst) begin
      haltreq_q         <= 1'b0;
      ndmreset_q        <= 1'b0;
      resethaltreq_q    <= 1'b0;
      hartsel_q         <= '0;
      autoexecdata_q    <= '0;
      autoexecprogbuf_q <= '0;
    end else begin
      // With dmactive written 0 the module is reset from the next cycle on.
      if (wr_dmcontrol) begin
        hartsel_q  <= wr_hartsel;
        ndmreset_q <= acc_wdata_i[DmcNdmreset];
        if (wr_hartsel == '0) begin
          haltreq_q <= acc_wdata_i[DmcHaltreq];
          if (acc_wdata_i[DmcSetresethaltreq]) begin
            resethaltreq_q <= 1'b1;
          end
          if (acc_wdata_i[DmcClrresethaltreq]) begin
            resethaltreq_q <= 1'b0;
          end
        end
      end
      if (wr && (acc_addr_i == DmAbstractauto) && !busy_q) begin
        autoexecprogbuf_q <= acc_wdata_i[23:16];
        autoexecdata_q    <= acc_wdata_i[1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hart run control: halted, resume, resumeack, havereset, halt on reset
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (dm_rst) begin
      havereset_q  <= 1'b1;
      resumeack_q  <= 1'b0;
      halted_q     <= 1'b0;
      resume_q     <= 1'b0;
      reset_halt_q <= 1'b0;
    end else begin
      if (wr_dmcontrol && (wr_hartsel == '0)) begin
        if (acc_wdata_i[DmcAckhavereset]) begin
          havereset_q <= 1'b0;
        end
        // resumereq is ignored with haltreq in the same write, and while a command runs
        if (acc_wdata_i[DmcResumereq] && !acc_wdata_i[DmcHaltreq] && sel_halted && !busy_q) begin
          resume_q    <= 1'b1;
          resumeack_q <= 1'b0;
        end
      end
      if (halted_i) begin
        halted_q     <= 1'b1;
        reset_halt_q <= 1'b0;
      end
      if (resuming_i) begin
        halted_q    <= 1'b0;
        resume_q    <= 1'b0;
        resumeack_q <= 1'b1;
      end
      if (hart_in_reset_i) begin
        havereset_q  <= 1'b1;
        halted_q     <= 1'b0;
        resume_q     <= 1'b0;
        reset_halt_q <= resethaltreq_q;
      end
    end
  end

  assign halt_req_o    = haltreq_q || reset_halt_q;
  assign reset_halt_o  = reset_halt_q;
  assign ndmreset_o    = ndmreset_q;
  assign flag_go_o     = go_q;
  assign flag_resume_o = resume_q;

  // ---------------------------------------------------------------------------------------
  // data0..1 (debugger and hart) and progbuf0..7 (debugger)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (dm_rst) begin
      data_q    <= '0;
      progbuf_q <= '0;
    end else begin
      if (wr && acc_data && !busy_q) begin
        data_q[data_idx] <= acc_wdata_i;
      end
      if (wr && acc_progbuf && !busy_q) begin
        progbuf_q[progbuf_idx] <= acc_wdata_i;
      end
      for (int b = 0; b < 8; b++) begin
        if (data_we_i[b]) begin
          data_q[b>>2][8*(b&3)+:8] <= data_wdata_i[8*b+:8];
        end
      end
    end
  end

  assign data_o    = data_q;
  assign progbuf_o = progbuf_q;

  // ---------------------------------------------------------------------------------------
  // Abstract-command program (12 words at 0x330), built from the executing command. The data
  // registers are reached relative to an auipc in a pointer register whose value waits in
  // dscratch0 (s0, or s1 when s0 is the register accessed). A CSR read moves the value through
  // s1 (saved in dscratch1), a CSR write through s0; the write's csrw is the one instruction
  // that can trap with a register not the hart's, so dscratch1 = 1 marks it for the debug
  // ROM's exception entry, which then keeps the hart's s0 from dscratch0. Every program
  // leaves dscratch1 0 before a program buffer (postexec) runs.
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] GprDataOffset = DmemData0 - (DmemAbstract + 12'h4);  // auipc: word 1
  localparam logic [11:0] CsrRdDataOffset = DmemData0 - (DmemAbstract + 12'hc);  // word 3
  localparam logic [11:0] CsrWrDataOffset = DmemData0 - (DmemAbstract + 12'h8);  // word 2

  logic       exec_gpr;
  logic [2:0] exec_funct3;
  logic [4:0] exec_reg;
  logic [4:0] gpr_ptr;

  assign exec_gpr    = (exec_q.regno[15:5] == RegnoGprBase[15:5]);
  assign exec_funct3 = (exec_q.aarsize == AarSize64) ? Funct3Double : Funct3Word;
  assign exec_reg    = exec_q.regno[4:0];
  assign gpr_ptr     = (exec_reg == RegS0) ? RegS1 : RegS0;

  // The command type and size checks were made at the start.
  logic unused_exec;
  assign unused_exec = ^{exec_q.cmdtype, exec_q.reserved23, exec_q.aarsize[2],
                         exec_q.aarpostincrement};

  always_comb begin
    for (int w = 0; w < AbstractWords; w++) begin
      abstract_o[w] = InstrNop;
    end
    abstract_o[AbstractWords-1] = exec_q.postexec ? InstrNop : InstrEbreak;
    if (exec_q.transfer && exec_gpr) begin
      abstract_o[0] = instr_csrw(CsrDscratch0, gpr_ptr);
      abstract_o[1] = instr_auipc(gpr_ptr);
      abstract_o[2] = exec_q.write ? instr_load(exec_funct3, exec_reg, gpr_ptr, GprDataOffset) :
          instr_store(exec_funct3, exec_reg, gpr_ptr, GprDataOffset);
      abstract_o[3] = instr_csrr(CsrDscratch0, gpr_ptr);
    end else if (exec_q.transfer && exec_q.write) begin
      abstract_o[0] = instr_csrw(CsrDscratch0, RegS0);
      abstract_o[1] = instr_csrwi(CsrDscratch1, 5'd1);
      abstract_o[2] = instr_auipc(RegS0);
      abstract_o[3] = instr_load(exec_funct3, RegS0, RegS0, CsrWrDataOffset);
      abstract_o[4] = instr_csrw(exec_q.regno[11:0], RegS0);
      abstract_o[5] = instr_csrr(CsrDscratch0, RegS0);
      abstract_o[6] = instr_csrwi(CsrDscratch1, 5'd0);
    end else if (exec_q.transfer) begin
      // A trap of the csrr leaves s0 and s1 the hart's, whatever dscratch1 holds then.
      abstract_o[0] = instr_csrw(CsrDscratch0, RegS0);
      abstract_o[1] = instr_csrw(CsrDscratch1, RegS1);
      abstract_o[2] = instr_csrr(exec_q.regno[11:0], RegS1);
      abstract_o[3] = instr_auipc(RegS0);
      abstract_o[4] = instr_store(exec_funct3, RegS1, RegS0, CsrRdDataOffset);
      abstract_o[5] = instr_csrr(CsrDscratch0, RegS0);
      abstract_o[6] = instr_csrr(CsrDscratch1, RegS1);
      abstract_o[7] = instr_csrwi(CsrDscratch1, 5'd0);
    end
  end

endmodule
