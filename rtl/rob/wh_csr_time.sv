// Platform time crossing: time_i (the platform's mtime, sys_clk_i domain) is sampled every
// sys_clk_i cycle into a dual-clock FIFO of the common cells (wh_async_fifo) and the core
// side keeps the last value popped; time_o feeds the time CSR and the Sstc comparison.
// Latency: a sample reaches time_o 4 to 5 clk_i edges after it was taken. Samples are
// dropped, never reordered, while the FIFO is full, so time_o never runs backwards.
// Resets: as the bus interface's FIFOs, each FIFO half is reset by its own domain's reset and
// by the other domain's reset through a wh_sync, so a reset of either domain alone leaves the
// FIFO consistent; while a half is held in reset by the other domain nothing enters or
// leaves it (time_o holds its value). Each reset lasts at least eight cycles of the slower
// clock (integration guide, "Clocks and resets"), so the level crosses. time_o is 0 after
// rst_i until the first sample arrives.
// Handshakes: internal (push while the FIFO has room, pop whenever it has data).
module wh_csr_time
  import wh_pkg::*;
(
    // Core clock domain
    input  logic  clk_i,
    input  logic  rst_i,
    output xlen_t time_o,
    // System clock domain
    input  logic  sys_clk_i,
    input  logic  sys_rst_i,
    input  xlen_t time_i
);

  localparam int unsigned Depth = 4;

  logic  wr_ready;
  logic  rd_valid;
  xlen_t rd_data;
  xlen_t time_q;
  logic  core_fifo_rst;
  logic  sys_fifo_rst;
  logic  pop;

  // Each half is reset by its own domain's reset and by the other domain's (wh_fifo_rst).
  wh_fifo_rst i_fifo_rst (
      .clk_a_i(clk_i),
      .rst_a_i(rst_i),
      .rst_a_o(core_fifo_rst),
      .clk_b_i(sys_clk_i),
      .rst_b_i(sys_rst_i),
      .rst_b_o(sys_fifo_rst)
  );
  assign pop = rd_valid && !core_fifo_rst;

  wh_async_fifo #(
      .T    (xlen_t),
      .Depth(Depth)
  ) i_fifo (
      .wr_clk_i  (sys_clk_i),
      .wr_rst_i  (sys_fifo_rst),
      .wr_valid_i(1'b1),
      .wr_ready_o(wr_ready),
      .wr_data_i (time_i),
      .rd_clk_i  (clk_i),
      .rd_rst_i  (core_fifo_rst),
      .rd_valid_o(rd_valid),
      .rd_ready_i(!core_fifo_rst),
      .rd_data_o (rd_data)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      time_q <= '0;
    end else if (pop) begin
      time_q <= rd_data;
    end
  end

  assign time_o = time_q;

  logic unused_ready;
  assign unused_ready = wr_ready;

endmodule
