// Dual-clock FIFO with Gray-coded pointers crossing through wh_sync.
// Latency: a push is visible at the read side 3 to 4 rd_clk_i edges later; a pop frees space
// for the writer 3 to 4 wr_clk_i edges later. Full and empty are pessimistic, never wrong.
// Handshakes: push when wr_valid_i && wr_ready_o (wr_clk_i); pop when rd_valid_o &&
// rd_ready_i (rd_clk_i). rd_data_o is valid while rd_valid_o is high.
// Resets: wr_rst_i and rd_rst_i are synchronous to their clocks and must be asserted together
// (from one source through a wh_rst_sync per domain).
// Depth: the round trip of a pointer is about 3 cycles of the writer plus 3 of the reader;
// Depth 8 sustains one transfer per cycle of the slower clock up to a 2:1 clock ratio.
module wh_async_fifo #(
    parameter  type         T         = logic         [31:0],
    parameter  int unsigned Depth     = 8,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    // Write side, wr_clk_i domain
    input  logic wr_clk_i,
    input  logic wr_rst_i,
    input  logic wr_valid_i,
    output logic wr_ready_o,
    input  T     wr_data_i,
    // Read side, rd_clk_i domain
    input  logic rd_clk_i,
    input  logic rd_rst_i,
    output logic rd_valid_o,
    input  logic rd_ready_i,
    output T     rd_data_o
);

  // Pointers carry one bit above the address to tell full from empty.
  typedef logic [AddrWidth:0] ptr_t;

  T     data_q                                                         [Depth];
  ptr_t wr_bin_q;
  ptr_t wr_gray_q;
  ptr_t rd_bin_q;
  ptr_t rd_gray_q;
  ptr_t wr_bin_d;
  ptr_t rd_bin_d;
  ptr_t rd_gray_wr;  // read pointer synchronized into the write domain
  ptr_t wr_gray_rd;  // write pointer synchronized into the read domain
  logic push;
  logic pop;

  if (Depth < 4) begin : gen_depth_min_check
    $error("wh_async_fifo: Depth must be at least 4");
  end
  if ((1 << AddrWidth) != Depth) begin : gen_depth_pow2_check
    $error("wh_async_fifo: Depth must be a power of two");
  end

  function automatic ptr_t bin2gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Write domain
  // Full: the read pointer is one lap behind, i.e. Gray codes equal but for the two MSBs.
  assign wr_ready_o = (wr_gray_q != {~rd_gray_wr[AddrWidth:AddrWidth-1],
                                     rd_gray_wr[AddrWidth-2:0]});
  assign push = wr_valid_i && wr_ready_o;
  assign wr_bin_d = wr_bin_q + ptr_t'(push);

  always_ff @(posedge wr_clk_i) begin
    if (wr_rst_i) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin2gray(wr_bin_d);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      data_q[wr_bin_q[AddrWidth-1:0]] <= wr_data_i;
    end
  end

  wh_sync #(
      .Width (AddrWidth + 1),
      .Stages(2)
  ) i_sync_rd_ptr (
      .clk_i(wr_clk_i),
      .rst_i(wr_rst_i),
      .d_i  (rd_gray_q),
      .q_o  (rd_gray_wr)
  );

  // Read domain
  assign rd_valid_o = (rd_gray_q != wr_gray_rd);
  assign pop        = rd_valid_o && rd_ready_i;
  assign rd_bin_d   = rd_bin_q + ptr_t'(pop);
  // The entry was written before its Gray write pointer crossed, so it is stable here.
  assign rd_data_o  = data_q[rd_bin_q[AddrWidth-1:0]];

  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_i) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin2gray(rd_bin_d);
    end
  end

  wh_sync #(
      .Width (AddrWidth + 1),
      .Stages(2)
  ) i_sync_wr_ptr (
      .clk_i(rd_clk_i),
      .rst_i(rd_rst_i),
      .d_i  (wr_gray_q),
      .q_o  (wr_gray_rd)
  );

endmodule
