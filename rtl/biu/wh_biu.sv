// Bus interface unit: the instruction and data caches' and the debug module's system bus
// access wh_mem_if ports onto one AXI4 master.
// Core side (clk_i): round-robin AR and AW arbitration, a free AXI ID per request (8 read, 8
// write), W beats in AW order, R and B routed back by ID with the client's tag. System side
// (sys_clk_i): the AXI4 channels, driven from and into one wh_async_fifo per channel.
// Latency (400 / 250 MHz): AR accepted in core cycle T reaches the AXI port after the AR
// FIFO's synchronization, about 5 to 8 core cycles; an R beat accepted on AXI reaches its
// client 4 to 5 core cycles later. R sustains one beat per system cycle.
// Handshakes: clients use wh_mem_if (valid/ready on AR, AW, W; R and B always accepted); the
// AXI port follows AXI4 (valid never waits for ready, payload stable until the handshake) and
// every AXI output leaves from a system-clock register (wh_biu_slice on AR, AW, W; the
// registered ready of a wh_biu_skid on R, B).
// Errors: SLVERR and DECERR set r_err on the beat or b_err on the response. A response whose
// ID is not in flight on AXI at its handshake (wh_biu_inflight), or an RLAST that disagrees
// with the burst length, is dropped (or ends its burst with an error) and reported on
// bus_err_o (BUS_ERR_PROTOCOL, the ID in addr), merged with dcache_err_i (first).
// Ordering: a read and a write of one 64-byte line are never in flight together; the later
// one waits until the earlier has its B or its last R beat (AXI orders neither channel
// against the other), so an instruction fetch never overtakes the data cache's write-back.
// Resets: each FIFO half is reset by both domains' resets (the other's through a wh_sync); a
// system-side reset alone only while no ID is in flight (integration guide, drain rule).
module wh_biu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_biu_pkg::*;
#(
    parameter bit ProtNonSecure = 1'b0  // AxPROT[1]: 1 marks every access non-secure
) (
    // Core clock domain
    input  logic                                     clk_i,
    input  logic                                     rst_i,
    // AXI system clock domain
    input  logic                                     sys_clk_i,
    input  logic                                     sys_rst_i,
    // Client 0: instruction cache
           wh_mem_if.biu                             icache_i,
    // Client 1: data cache
           wh_mem_if.biu                             dcache_i,
    // Client 2: debug module system bus access (single transfers)
           wh_mem_if.biu                             debug_i,
    // Imprecise bus errors: from the data cache in, merged with protocol errors out
           wh_bus_err_if.sink                        dcache_err_i,
           wh_bus_err_if.source                      bus_err_o,
    // Performance events: EV_AXI_READ_BEAT, EV_AXI_WRITE_BEAT, EV_BUS_ERROR
           wh_perf_if.source                         perf_o,
    // AXI4 write address channel
    output logic                                     axi_aw_valid_o,
    input  logic                                     axi_aw_ready_i,
    output logic                [    AxiIdWidth-1:0] axi_aw_id_o,
    output logic                [    PAddrWidth-1:0] axi_aw_addr_o,
    output logic                [               7:0] axi_aw_len_o,
    output logic                [               2:0] axi_aw_size_o,
    output logic                [               1:0] axi_aw_burst_o,
    output logic                                     axi_aw_lock_o,
    output logic                [               3:0] axi_aw_cache_o,
    output logic                [               2:0] axi_aw_prot_o,
    // AXI4 write data channel
    output logic                                     axi_w_valid_o,
    input  logic                                     axi_w_ready_i,
    output logic                [  AxiDataWidth-1:0] axi_w_data_o,
    output logic                [AxiDataWidth/8-1:0] axi_w_strb_o,
    output logic                                     axi_w_last_o,
    // AXI4 write response channel
    input  logic                                     axi_b_valid_i,
    output logic                                     axi_b_ready_o,
    input  logic                [    AxiIdWidth-1:0] axi_b_id_i,
    input  logic                [               1:0] axi_b_resp_i,
    // AXI4 read address channel
    output logic                                     axi_ar_valid_o,
    input  logic                                     axi_ar_ready_i,
    output logic                [    AxiIdWidth-1:0] axi_ar_id_o,
    output logic                [    PAddrWidth-1:0] axi_ar_addr_o,
    output logic                [               7:0] axi_ar_len_o,
    output logic                [               2:0] axi_ar_size_o,
    output logic                [               1:0] axi_ar_burst_o,
    output logic                                     axi_ar_lock_o,
    output logic                [               3:0] axi_ar_cache_o,
    output logic                [               2:0] axi_ar_prot_o,
    // AXI4 read data channel
    input  logic                                     axi_r_valid_i,
    output logic                                     axi_r_ready_o,
    input  logic                [    AxiIdWidth-1:0] axi_r_id_i,
    input  logic                [  AxiDataWidth-1:0] axi_r_data_i,
    input  logic                [               1:0] axi_r_resp_i,
    input  logic                                     axi_r_last_i
);

  // Depths: see the BIU specification (throughput of each channel across the crossing).
  localparam int unsigned ArFifoDepth = 4;
  localparam int unsigned AwFifoDepth = 4;
  localparam int unsigned WFifoDepth = 8;
  localparam int unsigned RFifoDepth = 8;
  localparam int unsigned BFifoDepth = 4;

  // Client signals gathered into arrays indexed by client number.
  logic        [NumClients-1:0] ar_valid;
  biu_req_t                     ar_req           [NumClients];
  logic        [NumClients-1:0] ar_ready;
  logic        [NumClients-1:0] r_valid;
  biu_r_beat_t                  r_beat;
  logic        [NumClients-1:0] aw_valid;
  biu_req_t                     aw_req           [NumClients];
  logic        [NumClients-1:0] aw_ready;
  logic        [NumClients-1:0] w_valid;
  biu_w_t                       w_beat           [NumClients];
  logic        [NumClients-1:0] w_ready;
  logic        [NumClients-1:0] b_valid;
  biu_b_resp_t                  b_resp;

  // Core side of the FIFOs
  logic                         ar_push_valid;
  logic                         ar_push_ready;
  biu_ax_t                      ar_push_data;
  logic                         aw_push_valid;
  logic                         aw_push_ready;
  biu_ax_t                      aw_push_data;
  logic                         w_push_valid;
  logic                         w_push_ready;
  biu_w_t                       w_push_data;
  logic                         r_pop_valid;
  logic                         r_pop_ready;
  biu_r_t                       r_pop_data;
  logic                         b_pop_valid;
  logic                         b_pop_ready;
  biu_b_t                       b_pop_data;

  // System side of the FIFOs
  biu_ax_t                      ar_axi;
  biu_ax_t                      aw_axi;
  biu_w_t                       w_axi;
  biu_r_t                       r_axi;
  biu_b_t                       b_axi;

  logic                         read_beat;
  logic                         write_beat;
  logic                         rd_proto_err;
  axi_id_t                      rd_proto_id;
  logic                         wr_proto_err;
  axi_id_t                      wr_proto_id;
  // Resets of each FIFO half: its own domain's and the other domain's, synchronized
  logic                         core_fifo_rst;
  logic                         sys_fifo_rst;
  // Core side of the FIFOs before the reset gate
  logic                         ar_fifo_wr_ready;
  logic                         aw_fifo_wr_ready;
  logic                         w_fifo_wr_ready;
  logic                         r_fifo_rd_valid;
  logic                         b_fifo_rd_valid;
  // System side of the register slices
  biu_ax_t                      ar_out;
  biu_ax_t                      aw_out;
  biu_w_t                       w_out;
  logic                         ar_fifo_valid;
  logic                         ar_fifo_ready;
  logic                         aw_fifo_valid;
  logic                         aw_fifo_ready;
  logic                         w_fifo_valid;
  logic                         w_fifo_ready;
  logic                         r_fifo_valid;
  logic                         r_fifo_ready;
  biu_r_t                       r_fifo_data;
  logic                         b_fifo_valid;
  logic                         b_fifo_ready;
  biu_b_t                       b_fifo_data;
  // Responses whose ID is not in flight on AXI
  logic                         r_stale;
  logic                         b_stale;
  // Read-after-write ordering between the two paths
  logic        [ NumAxiIds-1:0] rd_busy;
  biu_line_t                    rd_line          [ NumAxiIds];
  logic                         rd_accept;
  biu_line_t                    rd_accept_line;
  logic        [ NumAxiIds-1:0] wr_busy;
  biu_line_t                    wr_line          [ NumAxiIds];

  // ---------------------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------------------
  assign ar_valid[ClientIcache] = icache_i.ar_valid;
  assign ar_req[ClientIcache] = '{
          addr: icache_i.ar_addr,
          len: icache_i.ar_len,
          size: icache_i.ar_size,
          cacheable: icache_i.ar_cacheable,
          instr: icache_i.ar_instr,
          priv: icache_i.ar_priv,
          tag: icache_i.ar_tag
      };
  assign ar_valid[ClientDcache] = dcache_i.ar_valid;
  assign ar_req[ClientDcache] = '{
          addr: dcache_i.ar_addr,
          len: dcache_i.ar_len,
          size: dcache_i.ar_size,
          cacheable: dcache_i.ar_cacheable,
          instr: dcache_i.ar_instr,
          priv: dcache_i.ar_priv,
          tag: dcache_i.ar_tag
      };
  assign ar_valid[ClientDebug] = debug_i.ar_valid;
  assign ar_req[ClientDebug] = '{
          addr: debug_i.ar_addr,
          len: debug_i.ar_len,
          size: debug_i.ar_size,
          cacheable: debug_i.ar_cacheable,
          instr: debug_i.ar_instr,
          priv: debug_i.ar_priv,
          tag: debug_i.ar_tag
      };
  assign icache_i.ar_ready = ar_ready[ClientIcache];
  assign dcache_i.ar_ready = ar_ready[ClientDcache];
  assign debug_i.ar_ready = ar_ready[ClientDebug];

  assign icache_i.r_valid = r_valid[ClientIcache];
  assign icache_i.r_data = r_beat.data;
  assign icache_i.r_last = r_beat.last;
  assign icache_i.r_err = r_beat.err;
  assign icache_i.r_tag = r_beat.tag;
  assign dcache_i.r_valid = r_valid[ClientDcache];
  assign dcache_i.r_data = r_beat.data;
  assign dcache_i.r_last = r_beat.last;
  assign dcache_i.r_err = r_beat.err;
  assign dcache_i.r_tag = r_beat.tag;
  assign debug_i.r_valid = r_valid[ClientDebug];
  assign debug_i.r_data = r_beat.data;
  assign debug_i.r_last = r_beat.last;
  assign debug_i.r_err = r_beat.err;
  assign debug_i.r_tag = r_beat.tag;

  // Writes carry no instruction attribute.
  assign aw_valid[ClientIcache] = icache_i.aw_valid;
  assign aw_req[ClientIcache] = '{
          addr: icache_i.aw_addr,
          len: icache_i.aw_len,
          size: icache_i.aw_size,
          cacheable: icache_i.aw_cacheable,
          instr: 1'b0,
          priv: icache_i.aw_priv,
          tag: icache_i.aw_tag
      };
  assign aw_valid[ClientDcache] = dcache_i.aw_valid;
  assign aw_req[ClientDcache] = '{
          addr: dcache_i.aw_addr,
          len: dcache_i.aw_len,
          size: dcache_i.aw_size,
          cacheable: dcache_i.aw_cacheable,
          instr: 1'b0,
          priv: dcache_i.aw_priv,
          tag: dcache_i.aw_tag
      };
  assign aw_valid[ClientDebug] = debug_i.aw_valid;
  assign aw_req[ClientDebug] = '{
          addr: debug_i.aw_addr,
          len: debug_i.aw_len,
          size: debug_i.aw_size,
          cacheable: debug_i.aw_cacheable,
          instr: 1'b0,
          priv: debug_i.aw_priv,
          tag: debug_i.aw_tag
      };
  assign icache_i.aw_ready = aw_ready[ClientIcache];
  assign dcache_i.aw_ready = aw_ready[ClientDcache];
  assign debug_i.aw_ready = aw_ready[ClientDebug];

  assign w_valid[ClientIcache] = icache_i.w_valid;
  assign w_beat[ClientIcache] = '{
          data: icache_i.w_data,
          strb: icache_i.w_strb,
          last: icache_i.w_last
      };
  assign w_valid[ClientDcache] = dcache_i.w_valid;
  assign w_beat[ClientDcache] = '{
          data: dcache_i.w_data,
          strb: dcache_i.w_strb,
          last: dcache_i.w_last
      };
  assign w_valid[ClientDebug] = debug_i.w_valid;
  assign w_beat[ClientDebug] = '{
          data: debug_i.w_data,
          strb: debug_i.w_strb,
          last: debug_i.w_last
      };
  assign icache_i.w_ready = w_ready[ClientIcache];
  assign dcache_i.w_ready = w_ready[ClientDcache];
  assign debug_i.w_ready = w_ready[ClientDebug];

  assign icache_i.b_valid = b_valid[ClientIcache];
  assign icache_i.b_err = b_resp.err;
  assign icache_i.b_tag = b_resp.tag;
  assign dcache_i.b_valid = b_valid[ClientDcache];
  assign dcache_i.b_err = b_resp.err;
  assign dcache_i.b_tag = b_resp.tag;
  assign debug_i.b_valid = b_valid[ClientDebug];
  assign debug_i.b_err = b_resp.err;
  assign debug_i.b_tag = b_resp.tag;

  // ---------------------------------------------------------------------------------------
  // Core-domain read and write paths
  // ---------------------------------------------------------------------------------------
  wh_biu_read i_read (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .ar_valid_i      (ar_valid),
      .ar_req_i        (ar_req),
      .ar_ready_o      (ar_ready),
      .ar_push_valid_o (ar_push_valid),
      .ar_push_ready_i (ar_push_ready),
      .ar_push_data_o  (ar_push_data),
      .r_pop_valid_i   (r_pop_valid),
      .r_pop_ready_o   (r_pop_ready),
      .r_pop_data_i    (r_pop_data),
      .r_valid_o       (r_valid),
      .r_beat_o        (r_beat),
      .read_beat_o     (read_beat),
      .proto_err_o     (rd_proto_err),
      .proto_id_o      (rd_proto_id),
      .wr_busy_i       (wr_busy),
      .wr_line_i       (wr_line),
      .rd_busy_o       (rd_busy),
      .rd_line_o       (rd_line),
      .rd_accept_o     (rd_accept),
      .rd_accept_line_o(rd_accept_line)
  );

  wh_biu_write i_write (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .aw_valid_i      (aw_valid),
      .aw_req_i        (aw_req),
      .aw_ready_o      (aw_ready),
      .w_valid_i       (w_valid),
      .w_beat_i        (w_beat),
      .w_ready_o       (w_ready),
      .aw_push_valid_o (aw_push_valid),
      .aw_push_ready_i (aw_push_ready),
      .aw_push_data_o  (aw_push_data),
      .w_push_valid_o  (w_push_valid),
      .w_push_ready_i  (w_push_ready),
      .w_push_data_o   (w_push_data),
      .b_pop_valid_i   (b_pop_valid),
      .b_pop_ready_o   (b_pop_ready),
      .b_pop_data_i    (b_pop_data),
      .b_valid_o       (b_valid),
      .b_resp_o        (b_resp),
      .write_beat_o    (write_beat),
      .proto_err_o     (wr_proto_err),
      .proto_id_o      (wr_proto_id),
      .rd_busy_i       (rd_busy),
      .rd_line_i       (rd_line),
      .rd_accept_i     (rd_accept),
      .rd_accept_line_i(rd_accept_line),
      .wr_busy_o       (wr_busy),
      .wr_line_o       (wr_line)
  );

  // ---------------------------------------------------------------------------------------
  // Imprecise errors, one a cycle on bus_err_o: the data cache's first, then a read-side and
  // a write-side protocol error, each of which waits in its own register when it loses (the
  // record keeps the first error only; an error meeting a full register is counted by
  // EV_BUS_ERROR but not presented). The address of a protocol error is {write, AXI ID}.
  // ---------------------------------------------------------------------------------------
  logic   rd_hold_q;
  logic   wr_hold_q;
  paddr_t rd_hold_addr_q;
  paddr_t wr_hold_addr_q;
  logic   rd_pend;
  logic   wr_pend;
  paddr_t rd_addr;
  paddr_t wr_addr;
  logic   rd_send;
  logic   wr_send;

  assign rd_pend = rd_hold_q || rd_proto_err;
  assign wr_pend = wr_hold_q || wr_proto_err;
  assign rd_addr = rd_hold_q ? rd_hold_addr_q : paddr_t'({1'b0, rd_proto_id});
  assign wr_addr = wr_hold_q ? wr_hold_addr_q : paddr_t'({1'b1, wr_proto_id});
  assign rd_send = !dcache_err_i.valid && rd_pend;
  assign wr_send = !dcache_err_i.valid && !rd_pend && wr_pend;

  always_comb begin
    bus_err_o.valid = dcache_err_i.valid || rd_pend || wr_pend;
    bus_err_o.kind  = dcache_err_i.valid ? dcache_err_i.kind : BUS_ERR_PROTOCOL;
    bus_err_o.addr  = dcache_err_i.valid ? dcache_err_i.addr : (rd_pend ? rd_addr : wr_addr);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_hold_q <= 1'b0;
      wr_hold_q <= 1'b0;
    end else begin
      rd_hold_q <= rd_pend && !rd_send;
      wr_hold_q <= wr_pend && !wr_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rd_hold_q && rd_proto_err && !rd_send) begin
      rd_hold_addr_q <= rd_addr;
    end
    if (!wr_hold_q && wr_proto_err && !wr_send) begin
      wr_hold_addr_q <= wr_addr;
    end
  end

  always_comb begin
    perf_o.inc = '0;
    perf_o.inc[EV_AXI_READ_BEAT] = 3'(read_beat);
    perf_o.inc[EV_AXI_WRITE_BEAT] = 3'(write_beat);
    perf_o.inc[EV_BUS_ERROR] = 3'(dcache_err_i.valid) + 3'(rd_proto_err) + 3'(wr_proto_err);
  end

  // ---------------------------------------------------------------------------------------
  // Resets of the FIFO halves
  // ---------------------------------------------------------------------------------------
  // Each half is reset by its own domain's reset and by the other domain's (wh_fifo_rst).
  wh_fifo_rst i_fifo_rst (
      .clk_a_i(clk_i),
      .rst_a_i(rst_i),
      .rst_a_o(core_fifo_rst),
      .clk_b_i(sys_clk_i),
      .rst_b_i(sys_rst_i),
      .rst_b_o(sys_fifo_rst)
  );

  // While a FIFO half is held in reset by the other domain, nothing enters or leaves it.
  assign ar_push_ready = ar_fifo_wr_ready && !core_fifo_rst;
  assign aw_push_ready = aw_fifo_wr_ready && !core_fifo_rst;
  assign w_push_ready  = w_fifo_wr_ready && !core_fifo_rst;
  assign r_pop_valid   = r_fifo_rd_valid && !core_fifo_rst;
  assign b_pop_valid   = b_fifo_rd_valid && !core_fifo_rst;

  // ---------------------------------------------------------------------------------------
  // Clock crossing: one asynchronous FIFO per channel
  // ---------------------------------------------------------------------------------------
  wh_async_fifo #(
      .T    (biu_ax_t),
      .Depth(ArFifoDepth)
  ) i_ar_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (core_fifo_rst),
      .wr_valid_i(ar_push_valid),
      .wr_ready_o(ar_fifo_wr_ready),
      .wr_data_i (ar_push_data),
      .rd_clk_i  (sys_clk_i),
      .rd_rst_i  (sys_fifo_rst),
      .rd_valid_o(ar_fifo_valid),
      .rd_ready_i(ar_fifo_ready),
      .rd_data_o (ar_axi)
  );

  wh_async_fifo #(
      .T    (biu_ax_t),
      .Depth(AwFifoDepth)
  ) i_aw_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (core_fifo_rst),
      .wr_valid_i(aw_push_valid),
      .wr_ready_o(aw_fifo_wr_ready),
      .wr_data_i (aw_push_data),
      .rd_clk_i  (sys_clk_i),
      .rd_rst_i  (sys_fifo_rst),
      .rd_valid_o(aw_fifo_valid),
      .rd_ready_i(aw_fifo_ready),
      .rd_data_o (aw_axi)
  );

  wh_async_fifo #(
      .T    (biu_w_t),
      .Depth(WFifoDepth)
  ) i_w_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (core_fifo_rst),
      .wr_valid_i(w_push_valid),
      .wr_ready_o(w_fifo_wr_ready),
      .wr_data_i (w_push_data),
      .rd_clk_i  (sys_clk_i),
      .rd_rst_i  (sys_fifo_rst),
      .rd_valid_o(w_fifo_valid),
      .rd_ready_i(w_fifo_ready),
      .rd_data_o (w_axi)
  );

  wh_async_fifo #(
      .T    (biu_r_t),
      .Depth(RFifoDepth)
  ) i_r_fifo (
      .wr_clk_i  (sys_clk_i),
      .wr_rst_i  (sys_fifo_rst),
      .wr_valid_i(r_fifo_valid),
      .wr_ready_o(r_fifo_ready),
      .wr_data_i (r_fifo_data),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (core_fifo_rst),
      .rd_valid_o(r_fifo_rd_valid),
      .rd_ready_i(r_pop_ready),
      .rd_data_o (r_pop_data)
  );

  wh_async_fifo #(
      .T    (biu_b_t),
      .Depth(BFifoDepth)
  ) i_b_fifo (
      .wr_clk_i  (sys_clk_i),
      .wr_rst_i  (sys_fifo_rst),
      .wr_valid_i(b_fifo_valid),
      .wr_ready_o(b_fifo_ready),
      .wr_data_i (b_fifo_data),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (core_fifo_rst),
      .rd_valid_o(b_fifo_rd_valid),
      .rd_ready_i(b_pop_ready),
      .rd_data_o (b_pop_data)
  );

  // ---------------------------------------------------------------------------------------
  // AXI port, system clock domain: a register slice on AR, AW and W, an input skid buffer with
  // a registered ready on R and B (no added latency on the responses)
  // ---------------------------------------------------------------------------------------
  wh_biu_slice #(
      .T(biu_ax_t)
  ) i_ar_slice (
      .clk_i      (sys_clk_i),
      .rst_i      (sys_fifo_rst),
      .in_valid_i (ar_fifo_valid),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (ar_axi),
      .out_valid_o(axi_ar_valid_o),
      .out_ready_i(axi_ar_ready_i),
      .out_data_o (ar_out)
  );

  wh_biu_slice #(
      .T(biu_ax_t)
  ) i_aw_slice (
      .clk_i      (sys_clk_i),
      .rst_i      (sys_fifo_rst),
      .in_valid_i (aw_fifo_valid),
      .in_ready_o (aw_fifo_ready),
      .in_data_i  (aw_axi),
      .out_valid_o(axi_aw_valid_o),
      .out_ready_i(axi_aw_ready_i),
      .out_data_o (aw_out)
  );

  wh_biu_slice #(
      .T(biu_w_t)
  ) i_w_slice (
      .clk_i      (sys_clk_i),
      .rst_i      (sys_fifo_rst),
      .in_valid_i (w_fifo_valid),
      .in_ready_o (w_fifo_ready),
      .in_data_i  (w_axi),
      .out_valid_o(axi_w_valid_o),
      .out_ready_i(axi_w_ready_i),
      .out_data_o (w_out)
  );

  wh_biu_skid #(
      .T(biu_r_t)
  ) i_r_skid (
      .clk_i      (sys_clk_i),
      .rst_i      (sys_fifo_rst),
      .in_valid_i (axi_r_valid_i),
      .in_ready_o (axi_r_ready_o),
      .in_data_i  (r_axi),
      .out_valid_o(r_fifo_valid),
      .out_ready_i(r_fifo_ready),
      .out_data_o (r_fifo_data)
  );

  wh_biu_skid #(
      .T(biu_b_t)
  ) i_b_skid (
      .clk_i      (sys_clk_i),
      .rst_i      (sys_fifo_rst),
      .in_valid_i (axi_b_valid_i),
      .in_ready_o (axi_b_ready_o),
      .in_data_i  (b_axi),
      .out_valid_o(b_fifo_valid),
      .out_ready_i(b_fifo_ready),
      .out_data_o (b_fifo_data)
  );

  // Whether a response's ID is in flight is decided here, at its AXI handshake, from the AXI
  // handshakes: the core side frees an ID at the end of its transaction and may give it out
  // again in the next cycle, several cycles before the new request's AR or AW is accepted on
  // AXI, so a stale response in between must not be taken for the new request's.
  wh_biu_inflight i_inflight (
      .clk_i    (sys_clk_i),
      .rst_i    (sys_fifo_rst),
      .ar_fire_i(axi_ar_valid_o && axi_ar_ready_i),
      .ar_id_i  (ar_out.id),
      .ar_len_i (ar_out.len),
      .aw_fire_i(axi_aw_valid_o && axi_aw_ready_i),
      .aw_id_i  (aw_out.id),
      .r_fire_i (axi_r_valid_i && axi_r_ready_o),
      .r_id_i   (axi_r_id_i),
      .r_last_i (axi_r_last_i),
      .r_stale_o(r_stale),
      .b_fire_i (axi_b_valid_i && axi_b_ready_o),
      .b_id_i   (axi_b_id_i),
      .b_stale_o(b_stale)
  );

  // AxPROT[1] (non-secure) is the integration's choice, the same for every access.
  assign axi_ar_id_o = ar_out.id;
  assign axi_ar_addr_o = ar_out.addr;
  assign axi_ar_len_o = ar_out.len;
  assign axi_ar_size_o = ar_out.size;
  assign axi_ar_burst_o = AxiBurstIncr;
  assign axi_ar_lock_o = 1'b0;
  assign axi_ar_cache_o = ar_out.cache;
  assign axi_ar_prot_o = {
    ar_out.prot[AxiProtInstruction], ProtNonSecure, ar_out.prot[AxiProtPrivileged]
  };

  assign axi_aw_id_o = aw_out.id;
  assign axi_aw_addr_o = aw_out.addr;
  assign axi_aw_len_o = aw_out.len;
  assign axi_aw_size_o = aw_out.size;
  assign axi_aw_burst_o = AxiBurstIncr;
  assign axi_aw_lock_o = 1'b0;
  assign axi_aw_cache_o = aw_out.cache;
  assign axi_aw_prot_o = {
    aw_out.prot[AxiProtInstruction], ProtNonSecure, aw_out.prot[AxiProtPrivileged]
  };

  assign axi_w_data_o = w_out.data;
  assign axi_w_strb_o = w_out.strb;
  assign axi_w_last_o = w_out.last;

  assign r_axi = '{
          id: axi_r_id_i,
          data: axi_r_data_i,
          resp: axi_r_resp_i,
          last: axi_r_last_i,
          stale: r_stale
      };
  assign b_axi = '{id: axi_b_id_i, resp: axi_b_resp_i, stale: b_stale};

endmodule
