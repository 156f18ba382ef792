// JTAG debug transport module (RISC-V External Debug Support 0.13.2, "Debug Transport
// Module"): TAP with IDCODE (0x01), dtmcs (0x10), dmi (0x11) and BYPASS (0x1f and every
// other instruction), and the crossing of DMI requests and responses between the tck domain
// and the core clock domain through two wh_async_fifo.
// dmi: Update-DR with op 1 (read) or 2 (write) sends a request unless one is in flight or a
// sticky error is set; Capture-DR returns the last response's data and op 0, or op 3 while
// the request is in flight (which sets the sticky busy error), or the sticky error. dtmcs:
// version 1, abits 7, dmistat (the sticky error), idle hint; dmireset clears the sticky
// error, dmihardreset resets both FIFOs and forgets the request in flight.
// Resets: trst_ni (asynchronous, active low, through a wh_rst_sync in each domain) resets the
// TAP, the DMI state and the crossing; dmihardreset the DMI state and the crossing; the TAP's
// Test-Logic-Reset its state and IR. The core's reset resets none of them: while the core
// side sees it (rst_i through a wh_sync) no request goes to the debug module, and the request
// the debug module held and each request that arrives are answered with op 2 (failed).
// The core side waits for the tck side's reset (its level through a wh_sync), so before tck
// has run (trst_ni low from power-up) it takes nothing from the crossing.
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
  logic                         trst_clk;
  logic                         hardreset_clk;
  logic                         xing_rst_tck;
  logic                         xing_rst_clk;
  logic                         tck_rst_clk;
  logic                         core_rst_clk;
  logic      [ JtagIrWidth-1:0] ir;
  logic                         capture_dr;
  logic                         shift_dr;
  logic                         update_dr;
  logic      [     DrWidth-1:0] dr_q;
  logic      [     DrWidth-1:0] dr_capture;
  logic      [     DrWidth-1:0] dr_shift;
  // DMI state (tck domain)
  logic                         hardreset_q;
  logic                         dmireset;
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
  logic                         req_pop;
  logic                         outstanding_q;
  logic                         dm_resp_push;
  logic                         req_lost;
  logic                         req_refused;
  logic                         resp_push;
  logic                         resp_push_ready;
  dmi_resp_t                    resp_push_data;

  // ---------------------------------------------------------------------------------------
  // Resets: each asynchronous source has its own synchronizer in each domain it resets; the
  // OR is taken of synchronized levels only. The TAP sees TRST alone (its TDO register also
  // TRST itself, as an asynchronous clear).
  // ---------------------------------------------------------------------------------------
  assign trst_async = !trst_ni;

  wh_rst_sync i_trst_tck (
      .clk_i      (tck_i),
      .rst_async_i(trst_async),
      .rst_o      (tap_rst)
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

  // hardreset_q is a tck-domain register.
  assign xing_rst_tck = tap_rst || hardreset_q;

  // The tck side's reset is set asynchronously by TRST and released on tck edges only, so it
  // is a known level from TRST on; the core side stays in reset until it is released. TRST's
  // part crosses from its tck-domain flop (an OR with hardreset_q could pulse between edges);
  // dmihardreset needs no crossing here: hardreset_clk is set by hardreset_q itself and
  // released two clk_i edges after it, later than the tck side.
  wh_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) i_tck_rst_clk (
      .clk_i(clk_i),
      .rst_i(trst_clk || hardreset_clk),
      .d_i  (tap_rst),
      .q_o  (tck_rst_clk)
  );

  assign xing_rst_clk = trst_clk || hardreset_clk || tck_rst_clk;

  // The core's reset as a level free of its asynchronous assertion: the core side's state
  // survives it, and it decides how a request is answered.
  wh_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) i_core_rst_clk (
      .clk_i(clk_i),
      .rst_i(xing_rst_clk),
      .d_i  (rst_i),
      .q_o  (core_rst_clk)
  );

  // ---------------------------------------------------------------------------------------
  // TAP and data registers
  // ---------------------------------------------------------------------------------------
  wh_dtm_tap i_tap (
      .tck_i       (tck_i),
      .rst_i       (tap_rst),
      .trst_ni     (trst_ni),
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

  assign dmireset = update_dr && (ir == IrDtmcs) && dr_q[DtmcsDmireset];

  // The status is kept through the core's reset: a request lost to it comes back as a failed
  // response from the core side.
  always_ff @(posedge tck_i) begin
    if (xing_rst_tck) begin
      busy_q   <= 1'b0;
      sticky_q <= DmiRespSuccess;
      addr_q   <= '0;
      data_q   <= '0;
    end else begin
      // A scan that captures a request in flight sets the sticky busy error.
      if (capture_dr && (ir == IrDmi) && busy_q && (sticky_q == '0)) begin
        sticky_q <= DmiRespBusy;
      end
      if (dmireset) begin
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
      .wr_rst_i  (xing_rst_tck),
      .wr_valid_i(req_push),
      .wr_ready_o(req_push_ready),
      .wr_data_i (req_push_data),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (xing_rst_clk),
      .rd_valid_o(req_valid),
      .rd_ready_i(req_pop),
      .rd_data_o (req_data)
  );

  // Core side: one request in flight; a response with none in flight (after dmihardreset)
  // is taken and dropped. While the core's reset is seen the debug module gets no request:
  // the one it held is lost with its state and answered with a failure here (unless the
  // debug module answers it in that cycle), and a request that arrives is refused with a
  // failure. One request is in the crossing at a time, so the failure finds room.
  assign dmi_o.req_valid = req_valid && !outstanding_q && !core_rst_clk && !xing_rst_clk;
  assign dmi_o.req_addr = req_data.addr;
  assign dmi_o.req_data = req_data.data;
  assign dmi_o.req_op = req_data.op;
  assign dmi_o.resp_ready = !outstanding_q || resp_push_ready;

  assign dm_resp_push = dmi_o.resp_valid && outstanding_q;
  assign req_lost = outstanding_q && core_rst_clk && !dmi_o.resp_valid;
  assign req_refused = req_valid && !outstanding_q && core_rst_clk && !xing_rst_clk;
  assign resp_push = dm_resp_push || req_lost || req_refused;
  assign req_pop = (dmi_o.req_valid && dmi_o.req_ready) || (req_refused && resp_push_ready);

  always_comb begin
    if (dm_resp_push) begin
      resp_push_data = '{data: dmi_o.resp_data, op: dmi_o.resp_op};
    end else begin
      resp_push_data = '{data: '0, op: DmiRespFailed};
    end
  end

  always_ff @(posedge clk_i) begin
    if (xing_rst_clk) begin
      outstanding_q <= 1'b0;
    end else if (dmi_o.req_valid && dmi_o.req_ready) begin
      outstanding_q <= 1'b1;
    end else if ((dm_resp_push || req_lost) && resp_push_ready) begin
      outstanding_q <= 1'b0;
    end
  end

  wh_async_fifo #(
      .T    (dmi_resp_t),
      .Depth(FifoDepth)
  ) i_resp_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (xing_rst_clk),
      .wr_valid_i(resp_push),
      .wr_ready_o(resp_push_ready),
      .wr_data_i (resp_push_data),
      .rd_clk_i  (tck_i),
      .rd_rst_i  (xing_rst_tck),
      .rd_valid_o(resp_pop_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (resp_pop_data)
  );

endmodule
