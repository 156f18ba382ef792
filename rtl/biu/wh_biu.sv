// Bus interface unit: the instruction and data caches' wh_mem_if ports onto one AXI4 master.
// Core side (clk_i): round-robin AR and AW arbitration, a free AXI ID per request (8 read, 8
// write), W beats in AW order, R and B routed back by ID with the client's tag. System side
// (sys_clk_i): the AXI4 channels, driven from and into one wh_async_fifo per channel.
// Latency (400 / 250 MHz): AR accepted in core cycle T reaches the AXI port after the AR
// FIFO's synchronization, about 5 to 8 core cycles; an R beat accepted on AXI reaches its
// client 4 to 5 core cycles later. R sustains one beat per system cycle.
// Handshakes: clients use wh_mem_if (valid/ready on AR, AW, W; R and B always accepted); the
// AXI port follows AXI4 (valid never waits for ready, payload stable until the handshake).
// Errors: SLVERR and DECERR set r_err on the beat or b_err on the response.
module wh_biu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_biu_pkg::*;
(
    // Core clock domain
    input  logic                                  clk_i,
    input  logic                                  rst_i,
    // AXI system clock domain
    input  logic                                  sys_clk_i,
    input  logic                                  sys_rst_i,
    // Client 0: instruction cache
           wh_mem_if.biu                          icache_i,
    // Client 1: data cache
           wh_mem_if.biu                          dcache_i,
    // Performance events: EV_AXI_READ_BEAT, EV_AXI_WRITE_BEAT
           wh_perf_if.source                      perf_o,
    // AXI4 write address channel
    output logic                                  axi_aw_valid_o,
    input  logic                                  axi_aw_ready_i,
    output logic             [    AxiIdWidth-1:0] axi_aw_id_o,
    output logic             [    PAddrWidth-1:0] axi_aw_addr_o,
    output logic             [               7:0] axi_aw_len_o,
    output logic             [               2:0] axi_aw_size_o,
    output logic             [               1:0] axi_aw_burst_o,
    output logic                                  axi_aw_lock_o,
    output logic             [               3:0] axi_aw_cache_o,
    output logic             [               2:0] axi_aw_prot_o,
    // AXI4 write data channel
    output logic                                  axi_w_valid_o,
    input  logic                                  axi_w_ready_i,
    output logic             [  AxiDataWidth-1:0] axi_w_data_o,
    output logic             [AxiDataWidth/8-1:0] axi_w_strb_o,
    output logic                                  axi_w_last_o,
    // AXI4 write response channel
    input  logic                                  axi_b_valid_i,
    output logic                                  axi_b_ready_o,
    input  logic             [    AxiIdWidth-1:0] axi_b_id_i,
    input  logic             [               1:0] axi_b_resp_i,
    // AXI4 read address channel
    output logic                                  axi_ar_valid_o,
    input  logic                                  axi_ar_ready_i,
    output logic             [    AxiIdWidth-1:0] axi_ar_id_o,
    output logic             [    PAddrWidth-1:0] axi_ar_addr_o,
    output logic             [               7:0] axi_ar_len_o,
    output logic             [               2:0] axi_ar_size_o,
    output logic             [               1:0] axi_ar_burst_o,
    output logic                                  axi_ar_lock_o,
    output logic             [               3:0] axi_ar_cache_o,
    output logic             [               2:0] axi_ar_prot_o,
    // AXI4 read data channel
    input  logic                                  axi_r_valid_i,
    output logic                                  axi_r_ready_o,
    input  logic             [    AxiIdWidth-1:0] axi_r_id_i,
    input  logic             [  AxiDataWidth-1:0] axi_r_data_i,
    input  logic             [               1:0] axi_r_resp_i,
    input  logic                                  axi_r_last_i
);

  // Depths: see the BIU specification (throughput of each channel across the crossing).
  localparam int unsigned ArFifoDepth = 4;
  localparam int unsigned AwFifoDepth = 4;
  localparam int unsigned WFifoDepth = 8;
  localparam int unsigned RFifoDepth = 8;
  localparam int unsigned BFifoDepth = 4;

  // Client signals gathered into arrays indexed by client number.
  logic        [NumClients-1:0] ar_valid;
  biu_req_t                     ar_req        [NumClients];
  logic        [NumClients-1:0] ar_ready;
  logic        [NumClients-1:0] r_valid;
  biu_r_beat_t                  r_beat;
  logic        [NumClients-1:0] aw_valid;
  biu_req_t                     aw_req        [NumClients];
  logic        [NumClients-1:0] aw_ready;
  logic        [NumClients-1:0] w_valid;
  biu_w_t                       w_beat        [NumClients];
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
  assign icache_i.ar_ready = ar_ready[ClientIcache];
  assign dcache_i.ar_ready = ar_ready[ClientDcache];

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
  assign icache_i.aw_ready = aw_ready[ClientIcache];
  assign dcache_i.aw_ready = aw_ready[ClientDcache];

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
  assign icache_i.w_ready = w_ready[ClientIcache];
  assign dcache_i.w_ready = w_ready[ClientDcache];

  assign icache_i.b_valid = b_valid[ClientIcache];
  assign icache_i.b_err = b_resp.err;
  assign icache_i.b_tag = b_resp.tag;
  assign dcache_i.b_valid = b_valid[ClientDcache];
  assign dcache_i.b_err = b_resp.err;
  assign dcache_i.b_tag = b_resp.tag;

  // ---------------------------------------------------------------------------------------
  // Core-domain read and write paths
  // ---------------------------------------------------------------------------------------
  wh_biu_read i_read (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .ar_valid_i     (ar_valid),
      .ar_req_i       (ar_req),
      .ar_ready_o     (ar_ready),
      .ar_push_valid_o(ar_push_valid),
      .ar_push_ready_i(ar_push_ready),
      .ar_push_data_o (ar_push_data),
      .r_pop_valid_i  (r_pop_valid),
      .r_pop_ready_o  (r_pop_ready),
      .r_pop_data_i   (r_pop_data),
      .r_valid_o      (r_valid),
      .r_beat_o       (r_beat),
      .read_beat_o    (read_beat)
  );

  wh_biu_write i_write (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .aw_valid_i     (aw_valid),
      .aw_req_i       (aw_req),
      .aw_ready_o     (aw_ready),
      .w_valid_i      (w_valid),
      .w_beat_i       (w_beat),
      .w_ready_o      (w_ready),
      .aw_push_valid_o(aw_push_valid),
      .aw_push_ready_i(aw_push_ready),
      .aw_push_data_o (aw_push_data),
      .w_push_valid_o (w_push_valid),
      .w_push_ready_i (w_push_ready),
      .w_push_data_o  (w_push_data),
      .b_pop_valid_i  (b_pop_valid),
      .b_pop_ready_o  (b_pop_ready),
      .b_pop_data_i   (b_pop_data),
      .b_valid_o      (b_valid),
      .b_resp_o       (b_resp),
      .write_beat_o   (write_beat)
  );

  always_comb begin
    perf_o.inc = '0;
    perf_o.inc[EV_AXI_READ_BEAT] = 3'(read_beat);
    perf_o.inc[EV_AXI_WRITE_BEAT] = 3'(write_beat);
  end

  // ---------------------------------------------------------------------------------------
  // Clock crossing: one asynchronous FIFO per channel
  // ---------------------------------------------------------------------------------------
  wh_async_fifo #(
      .T    (biu_ax_t),
      .Depth(ArFifoDepth)
  ) i_ar_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (rst_i),
      .wr_valid_i(ar_push_valid),
      .wr_ready_o(ar_push_ready),
      .wr_data_i (ar_push_data),
      .rd_clk_i  (sys_clk_i),
      .rd_rst_i  (sys_rst_i),
      .rd_valid_o(axi_ar_valid_o),
      .rd_ready_i(axi_ar_ready_i),
      .rd_data_o (ar_axi)
  );

  wh_async_fifo #(
      .T    (biu_ax_t),
      .Depth(AwFifoDepth)
  ) i_aw_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (rst_i),
      .wr_valid_i(aw_push_valid),
      .wr_ready_o(aw_push_ready),
      .wr_data_i (aw_push_data),
      .rd_clk_i  (sys_clk_i),
      .rd_rst_i  (sys_rst_i),
      .rd_valid_o(axi_aw_valid_o),
      .rd_ready_i(axi_aw_ready_i),
      .rd_data_o (aw_axi)
  );

  wh_async_fifo #(
      .T    (biu_w_t),
      .Depth(WFifoDepth)
  ) i_w_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_i  (rst_i),
      .wr_valid_i(w_push_valid),
      .wr_ready_o(w_push_ready),
      .wr_data_i (w_push_data),
      .rd_clk_i  (sys_clk_i),
      .rd_rst_i  (sys_rst_i),
      .rd_valid_o(axi_w_valid_o),
      .rd_ready_i(axi_w_ready_i),
      .rd_data_o (w_axi)
  );

  wh_async_fifo #(
      .T    (biu_r_t),
      .Depth(RFifoDepth)
  ) i_r_fifo (
      .wr_clk_i  (sys_clk_i),
      .wr_rst_i  (sys_rst_i),
      .wr_valid_i(axi_r_valid_i),
      .wr_ready_o(axi_r_ready_o),
      .wr_data_i (r_axi),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (rst_i),
      .rd_valid_o(r_pop_valid),
      .rd_ready_i(r_pop_ready),
      .rd_data_o (r_pop_data)
  );

  wh_async_fifo #(
      .T    (biu_b_t),
      .Depth(BFifoDepth)
  ) i_b_fifo (
      .wr_clk_i  (sys_clk_i),
      .wr_rst_i  (sys_rst_i),
      .wr_valid_i(axi_b_valid_i),
      .wr_ready_o(axi_b_ready_o),
      .wr_data_i (b_axi),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (rst_i),
      .rd_valid_o(b_pop_valid),
      .rd_ready_i(b_pop_ready),
      .rd_data_o (b_pop_data)
  );

  // ---------------------------------------------------------------------------------------
  // AXI port, system clock domain
  // ---------------------------------------------------------------------------------------
  assign axi_ar_id_o = ar_axi.id;
  assign axi_ar_addr_o = ar_axi.addr;
  assign axi_ar_len_o = ar_axi.len;
  assign axi_ar_size_o = ar_axi.size;
  assign axi_ar_burst_o = AxiBurstIncr;
  assign axi_ar_lock_o = 1'b0;
  assign axi_ar_cache_o = ar_axi.cache;
  assign axi_ar_prot_o = ar_axi.prot;

  assign axi_aw_id_o = aw_axi.id;
  assign axi_aw_addr_o = aw_axi.addr;
  assign axi_aw_len_o = aw_axi.len;
  assign axi_aw_size_o = aw_axi.size;
  assign axi_aw_burst_o = AxiBurstIncr;
  assign axi_aw_lock_o = 1'b0;
  assign axi_aw_cache_o = aw_axi.cache;
  assign axi_aw_prot_o = aw_axi.prot;

  assign axi_w_data_o = w_axi.data;
  assign axi_w_strb_o = w_axi.strb;
  assign axi_w_last_o = w_axi.last;

  assign r_axi = '{id: axi_r_id_i, data: axi_r_data_i, resp: axi_r_resp_i, last: axi_r_last_i};
  assign b_axi = '{id: axi_b_id_i, resp: axi_b_resp_i};

endmodule
