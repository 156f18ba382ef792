// Debug module for one hart (RISC-V External Debug Support 0.13.2, "Debug Module"): the DMI
// slave, the registers and run control (wh_dm_regs), system bus access (wh_dm_sba, a client
// of the bus interface unit) and the debug memory the hart executes from in debug mode
// (wh_dm_mem, reached through the debug-region routers).
// DMI: one request a cycle; every request is answered, in order, from a one-entry response
// register the cycle after it is accepted (op 0: the module has no failing register access);
// a request is accepted when the response register is empty or being read.
// Resets: rst_i (the core's reset) resets the DMI handshake and dmactive; dmactive = 0 resets
// the rest of the module. ndmreset_o is dmcontrol.ndmreset stretched to at least
// NdmresetCycles cycles, so the reset of the hart and of the bus interface reaches every
// register (the bus interface synchronizes it into the AXI clock domain).
module wh_dm
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dbg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_i,
    // DMI from the debug transport (core clock domain)
           wh_dmi_if.slave          dmi_i,
    // Hart
           wh_dbg_if.dm             dbg_o,
    output logic                    ndmreset_o,
    // Debug memory: read ports of the instruction-cache and data-cache routers
    input  dm_beat_t                mem_rd0_beat_i,
    output logic            [127:0] mem_rd0_data_o,
    input  dm_beat_t                mem_rd1_beat_i,
    output logic            [127:0] mem_rd1_data_o,
    // Debug memory: write port of the data-cache router
    input  logic                    mem_wr_valid_i,
    input  dm_beat_t                mem_wr_beat_i,
    input  logic            [127:0] mem_wr_data_i,
    input  logic            [ 15:0] mem_wr_strb_i,
    // System bus access through the bus interface unit
           wh_mem_if.client         sba_o
);

  localparam int unsigned NdmresetCycles = 16;

  if (DebugSize != 40'h1000) begin : gen_chk_size
    $error("wh_dm: the debug memory map fills a 4 KiB region");
  end
  if ((DebugBase & (DebugSize - 1)) != '0) begin : gen_chk_base_align
    $error("wh_dm: DebugBase must be aligned to the region's 4 KiB");
  end
  if (DmDataWords != 2 || DmProgbufWords != 8) begin : gen_chk_words
    $error("wh_dm: the memory map holds 2 data words and 8 program-buffer words");
  end
  if (DebugHaltOffset != 40'(DmemRom) || DebugExceptionOffset != 40'(DmemRom + 12'h8))
  begin : gen_chk_entry
    $error("wh_dm: the debug ROM's entries are at 0x800 and 0x808");
  end
  if (DmemAbstract + 12'(4 * AbstractWords) != DmemProgbuf) begin : gen_chk_abstract
    $error("wh_dm: the abstract-command program must run on into the program buffer");
  end

  logic                           acc_valid;
  logic                           acc_write;
  logic [             31:0]       regs_rdata;
  logic [             31:0]       sba_rdata;
  logic                           resp_valid_q;
  logic [             31:0]       resp_data_q;
  logic                           dm_rst;
  logic                           ndmreset_req;
  logic [              4:0]       ndmreset_cnt_q;
  logic                           halted_ev;
  logic                           going_ev;
  logic                           resuming_ev;
  logic                           exception_ev;
  logic [              7:0]       data_we;
  logic [             63:0]       data_wdata;
  logic                           flag_go;
  logic                           flag_resume;
  logic [AbstractWords-1:0][31:0] abstract_words;
  logic [              7:0][31:0] progbuf_words;
  logic [              1:0][31:0] data_words;
  logic                           unused_hart_halted;

  // ---------------------------------------------------------------------------------------
  // DMI handshake
  // ---------------------------------------------------------------------------------------
  assign dmi_i.req_ready = !resp_valid_q || dmi_i.resp_ready;
  assign acc_valid = dmi_i.req_valid && dmi_i.req_ready && (dmi_i.req_op inside {DmiOpRead,
                                                                                 DmiOpWrite});
  assign acc_write = (dmi_i.req_op == DmiOpWrite);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      resp_valid_q <= 1'b0;
    end else if (dmi_i.req_valid && dmi_i.req_ready) begin
      resp_valid_q <= 1'b1;
    end else if (dmi_i.resp_ready) begin
      resp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dmi_i.req_valid && dmi_i.req_ready) begin
      resp_data_q <= (dmi_i.req_op == DmiOpRead) ? (regs_rdata | sba_rdata) : '0;
    end
  end

  assign dmi_i.resp_valid = resp_valid_q;
  assign dmi_i.resp_data  = resp_data_q;
  assign dmi_i.resp_op    = DmiRespSuccess;

  // ---------------------------------------------------------------------------------------
  // Registers and run control; system bus access
  // ---------------------------------------------------------------------------------------
  wh_dm_regs i_regs (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .acc_valid_i    (acc_valid),
      .acc_write_i    (acc_write),
      .acc_addr_i     (dmi_i.req_addr),
      .acc_wdata_i    (dmi_i.req_data),
      .acc_rdata_o    (regs_rdata),
      .dm_rst_o       (dm_rst),
      .ndmreset_o     (ndmreset_req),
      .hart_in_reset_i(dbg_o.hart_in_reset),
      .halt_req_o     (dbg_o.halt_req),
      .reset_halt_o   (dbg_o.reset_halt),
      .halted_i       (halted_ev),
      .going_i        (going_ev),
      .resuming_i     (resuming_ev),
      .exception_i    (exception_ev),
      .data_we_i      (data_we),
      .data_wdata_i   (data_wdata),
      .flag_go_o      (flag_go),
      .flag_resume_o  (flag_resume),
      .abstract_o     (abstract_words),
      .progbuf_o      (progbuf_words),
      .data_o         (data_words)
  );

  wh_dm_sba i_sba (
      .clk_i      (clk_i),
      .rst_dm_i   (dm_rst),
      .rst_bus_i  (dbg_o.hart_in_reset),
      .dmi_valid_i(acc_valid),
      .dmi_write_i(acc_write),
      .dmi_addr_i (dmi_i.req_addr),
      .dmi_wdata_i(dmi_i.req_data),
      .dmi_rdata_o(sba_rdata),
      .mem_o      (sba_o)
  );

  // The halted state comes from the debug ROM's HALTED and RESUMING writes.
  assign unused_hart_halted = dbg_o.hart_halted;

  // ---------------------------------------------------------------------------------------
  // ndmreset, stretched
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ndmreset_cnt_q <= '0;
    end else if (ndmreset_req) begin
      ndmreset_cnt_q <= 5'(NdmresetCycles);
    end else if (ndmreset_cnt_q != '0) begin
      ndmreset_cnt_q <= ndmreset_cnt_q - 1'b1;
    end
  end

  assign ndmreset_o = ndmreset_req || (ndmreset_cnt_q != '0);

  // ---------------------------------------------------------------------------------------
  // Debug memory
  // ---------------------------------------------------------------------------------------
  wh_dm_mem i_mem (
      .rd0_beat_i   (mem_rd0_beat_i),
      .rd0_data_o   (mem_rd0_data_o),
      .rd1_beat_i   (mem_rd1_beat_i),
      .rd1_data_o   (mem_rd1_data_o),
      .wr_valid_i   (mem_wr_valid_i),
      .wr_beat_i    (mem_wr_beat_i),
      .wr_data_i    (mem_wr_data_i),
      .wr_strb_i    (mem_wr_strb_i),
      .flag_go_i    (flag_go),
      .flag_resume_i(flag_resume),
      .abstract_i   (abstract_words),
      .progbuf_i    (progbuf_words),
      .data_i       (data_words),
      .halted_o     (halted_ev),
      .going_o      (going_ev),
      .resuming_o   (resuming_ev),
      .exception_o  (exception_ev),
      .data_we_o    (data_we),
      .data_wdata_o (data_wdata)
  );

endmodule
