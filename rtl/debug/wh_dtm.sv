// JTAG debug transport module (RISC-V External Debug Support 0.13.2, "Debug Transport
// Module"): TAP with IDCODE (0x01), dtmcs (0x10), dmi (0x11) and BYPASS (0x1f and every
// other instruction), and the crossing of DMI requests and responses between the tck domain
// and the core clock domain through two wh_async_fifo.
// dmi: Update-DR with op 1 (read) or 2 (write) sends a request unless one is in flight or a
// sticky error is set; Capture-DR returns the last response's data and op 0, or op 3 while
// the request is in flight (which sets the sticky busy error), or the sticky error. dtmcs:
// version 1, abits 7, dmistat (the sticky error), idle hint; dmireset clears the sticky
// error, dmihardreset resets both FIFOs and forgets the request in flight.
// Resets: the TAP (its state and IR) is reset by trst_ni (asynchronous, active low, through
// a wh_rst_sync on tck) or by its own Test-Logic-Reset, never by the core's reset, so a
// debugger's session survives a reset of the core. The DMI state and crossing are reset by
// trst_ni, the core's reset or dmihardreset: each asynchronous source passes its own
// wh_rst_sync in the domain it resets before the sources are ORed. The core side also waits for the
// tck side's release (its reset level through a wh_sync): tck-domain registers are only reset on
// tck edges, so until tck has run the core side takes nothing from the crossing.
// Latency: a request reaches the debug module 3 to 4 core cycles after its Update-DR; the
// response is visible to Capture-DR from the third rising tck edge after the debug module
// answers (dtmcs.idle asks for DtmIdleHint cycles in Run-Test/Idle).
module wh_dtm
  import wh_dbg_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter logic [31:0] JtagIdcode = 32'h0000_0001
) (
    // Core clock domain
    input  logic            clk_i,
    input  logic            rst_i,
    // JTAG (tck domain)
    input  logic            tck_i,
    input  logic            tms_i,
    input  logic            tdi_i,
    input  logic            trst_ni,
    output logic            tdo_o,
    output logic            tdo_oe_o,
    // DMI to the debug module (core clock domain)
           wh_dmi_if.master dmi_o
);

  if (JtagIdcode[0] != 1'b1) begin : gen_chk_idcode
    $error("wh_dtm: IDCODE bit 0 must be 1 (IEEE 1149.1)");
  end

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned DrWidth = DmiWidth;

  logic                         trst_async;
  logic                         tap_rst;
  logic                         core_rst_tck;
  logic                         trst_clk;
  logic                         hardreset_clk;
  logic                         dmi_rst_tck;
  logic                         dmi_rst_clk;
  logic                         tck_rst_clk;
  logic                         fifo_rst_clk;
  logic      [ JtagIrWidth-1:0] ir;
  logic                         capture_dr;
  logic                         shift_dr;
  logic                         update_dr;
  logic      [     DrWidth-1:0] dr_q;
  logic      [     DrWidth-1:0] dr_capture;
  logic      [     DrWidth-1:0] dr_shift;
  // DMI state (tck domain)
  logic                         hardreset_q;
  logic                         busy_q;
  logic      [             1:0] sticky_q;
  logic      [DmiAddrWidth-1:0] addr_q;
  logic      [            31:0] data_q;
  logic                         req_push;
  logic                         req_push_ready;
  dmi_req_t                     req_push_data;
  logic                         resp_pop_valid;
  dmi_resp_t                    resp_pop_data;
  logic                         dmi_update;
  logic      [             1:0] dmi_update_op;
  // Core clock side
  logic                         req_valid;
  dmi_req_t                     req_data;
  logic                         outstanding_q;
  logic                         resp_push_ready;

  // ---------------------------------------------------------------------------------------
  // Resets: each asynchronous source has its own synchronizer in each domain it resets; the
  // OR is taken of synchronized levels only. The TAP sees TRST alone.
  // ---------------------------------------------------------------------------------------
  assign trst_async = !trst_ni;

  wh_rst_sync i_trst_tck (
      .clk_i      (tck_i),
      .rst_async_i(trst_async),
      .rst_o      (tap_rst)
  );

  wh_rst_sync i_core_rst_tck (
      .clk_i      (tck_i),
      .rst_async_i(rst_i),
      .rst_o      (core_rst_tck)
  );

  wh_rst_sync i_trst_clk (
      .clk_i      (clk_i),
      .rst_async_i(trst_async),
      .rst_o      (trst_clk)
  );

  wh_rst_sync i_hardreset_clk (
      .clk_i      (clk_i),
      .rst_async_i(hardreset_q),
      .rst_o      (hardreset_clk)
  );

  // hardreset_q is a tck-domain register, rst_i a core-domain level.
  assign dmi_rst_tck = tap_rst || core_rst_tck || hardreset_q;
  assign dmi_rst_clk = rst_i || trst_clk || hardreset_clk;

  // The tck side's reset is set asynchronously and released on tck edges only, so it is a
  // known level from the core's reset on; the core side stays in reset until it is released.
  wh_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) i_tck_rst_clk (
      .clk_i(clk_i),
      .rst_i(dmi_rst_clk),
      .d_i  (dmi_rst_tck),
      .q_o  (tck_rst_clk)
  );

  assign fifo_rst_clk = dmi_rst_clk || tck_rst_clk;

  // ---------------------------------------------------------------------------------------
  // TAP and data registers
  // ---------------------------------------------------------------------------------------
  wh_dtm_tap i_tap (
      .tck_i       (tck_i),
      .rst_i       (tap_rst),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .ir_o        (ir),
      .capture_dr_o(capture_dr),
      .shift_dr_o  (shift_dr),
      .update_dr_o (update_dr),
      .dr_tdo_i    (dr_q[0]),
      .tdo_o       (tdo_o),
      .tdo_oe_o    (tdo_oe_o)
  );

  always_comb begin
    dr_capture = '0;
    unique case (ir)
      IrIdcode: dr_capture[31:0] = JtagIdcode;
      IrDtmcs: begin
        dr_capture[14:12] = DtmIdleHint;
        dr_capture[11:10] = sticky_q;
        dr_capture[9:4]   = 6'(DmiAddrWidth);
        dr_capture[3:0]   = DtmVersion;
      end
      IrDmi: begin
        dr_capture = {
          addr_q, data_q, ((sticky_q != '0) ? sticky_q : (busy_q ? DmiRespBusy : DmiRespSuccess))
        };
      end
      default:  dr_capture = '0;  // BYPASS: captures 0
    endcase
  end

  // Shift toward bit 0; tdi enters at the selected register's top bit.
  always_comb begin
    dr_shift = dr_q >> 1;
    unique case (ir)
      IrIdcode, IrDtmcs: dr_shift[31] = tdi_i;
      IrDmi:             dr_shift[DrWidth-1] = tdi_i;
      default:           dr_shift[0] = tdi_i;
    endcase
  end

  always_ff @(posedge tck_i) begin
    if (capture_dr) begin
      dr_q <= dr_capture;
    end else if (shift_dr) begin
      dr_q <= dr_shift;
    end
  end

  // ---------------------------------------------------------------------------------------
  // dtmcs and dmi state
  // ---------------------------------------------------------------------------------------
  assign dmi_update_op = dr_q[1:0];
  assign dmi_update = update_dr && (ir == IrDmi) && (sticky_q == '0) && !busy_q &&
                      (dmi_update_op inside {DmiOpRead, DmiOpWrite});
  assign req_push = dmi_update && req_push_ready;
  assign req_push_data = '{addr: dr_q[DrWidth-1:34], data: dr_q[33:2], op: dmi_update_op};

  always_ff @(posedge tck_i) begin
    if (tap_rst) begin
      hardreset_q <= 1'b0;
    end else begin
      hardreset_q <= update_dr && (ir == IrDtmcs) && dr_q[DtmcsDmihardreset];
    end
  end

  always_ff @(posedge tck_i) begin
    if (dmi_rst_tck) begin
      busy_q   <= 1'b0;
      sticky_q <= DmiRespSuccess;
      addr_q   <= '0;
      data_q   <= '0;
    end else begin
      // A scan that captures a request in flight sets the sticky busy error.
      if (capture_dr && (ir == IrDmi) && busy_q && (sticky_q == '0)) begin
        sticky_q <= DmiRespBusy;
      end
      if (update_dr && (ir == IrDtmcs) && dr_q[DtmcsDmireset]) begin
        sticky_q <= DmiRespSuccess;
      end
      if (dmi_update && !req_push_ready) begin
        sticky_q <= DmiRespBusy;
      end
      if (req_push) begin
        busy_q <= 1'b1;
        addr_q <= req_push_data.addr;
      end
      if (resp_pop_valid) begin
        busy_q <= 1'b0;
        data_q <= resp_pop_data.data;
        if ((resp_pop_data.op != DmiRespSuccess) && (sticky_q == '0)) begin
          sticky_q <= resp_pop_data.op;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Clock-domain crossing
  // ---------------------------------------------------------------------------------------
  wh_async_fifo #(
      .T    (dmi_req_t),
      .Depth(FifoDepth)
  ) i_req_fifo (
      .wr_clk_i  (tck_i),
      .wr_rst_i  (dmi_rst_tck),
      .wr_valid_i(req_push),
      .wr_ready_o(req_push_ready),
      .wr_data_i (req_push_data),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (fifo_rst_clk),
      .rd_valid_o(req_valid),
      .rd_ready_i(dmi_o.req_ready && !outstanding_q && !fifo_rst_clk),
      .rd_data_o (req_data)
  );

  // Core side: one request in flight; a response with none in flight (after dmihardreset)
  // is taken and dropped.
  assign dmi_o.req_valid  = req_valid && !outstanding_q && !fifo_rst_clk;
  assign dmi_o.req_addr   = req_data.addr;
  assign dmi_o.req_data   = req_data.data;
  assign dmi_o.req_op     = req_data.op;
  assign dmi_o.resp_ready = !outstanding_q || resp_push_ready;

  always_ff @(posedge clk_i) begin
    if (fifo_rst_clk) begin
      outstanding_q <= 1'b0;
    end else if (dmi_o.req_valid && dmi_o.req_ready) begin
      outstanding_q <= 1'b1;
    end else if (dmi_o.resp_valid && resp_push_ready) begin
      outstanding_q <= 1'b0;
    end
  end

  wh_async_fifo #(
      .T    (dmi_resp_t),
      .Depth(FifoDepth)
  ) i_resp_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (fifo_rst_clk),
      .wr_valid_i(dmi_o.resp_valid && outstanding_q),
      .wr_ready_o(resp_push_ready),
      .wr_data_i ('{data: dmi_o.resp_data, op: dmi_o.resp_op}),
      .rd_clk_i  (tck_i),
      .rd_rst_i  (dmi_rst_tck),
      .rd_valid_o(resp_pop_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (resp_pop_data)
  );

endmodule
