// Formal harness of wh_async_fifo (Depth 4, 4-bit data) with two unrelated clocks (SymbiYosys
// multiclock mode: each clock input may rise at any solver step). One reset source is
// synchronized into both domains, as the FIFO's header requires, and is released once after
// start-up. Proved: the true occupancy (binary write pointer minus binary read pointer) never
// exceeds Depth (no overflow) and is never negative (no underflow); the Gray pointers and their
// synchronized copies are Gray codes of pointers that lie between the other side's pointer and
// the owner's; and every value pops in push order, checked for an arbitrary push number
// against a ghost counter in each domain. The same properties run as concurrent SVA in the
// Verilator benches through wh_async_fifo_chk.
module wh_async_fifo_formal (
    input logic       wr_clk_i,
    input logic       rd_clk_i,
    input logic       wr_valid_i,
    input logic [3:0] wr_data_i,
    input logic       rd_ready_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned AddrWidth = 2;

  typedef logic [AddrWidth:0] ptr_t;

  logic       wr_ready;
  logic       rd_valid;
  logic [3:0] rd_data;
  logic       wr_rst_q;  // the reset source, registered in each domain (a one-stage stand-in
  logic       rd_rst_q;  // for wh_rst_sync: both see the same source, at their own edges)

  wh_async_fifo #(
      .T    (logic [3:0]),
      .Depth(Depth)
  ) dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_i  (wr_rst_q),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_i  (rd_rst_q),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  function automatic ptr_t gray2bin(ptr_t gray);
    ptr_t bin;
    bin[AddrWidth] = gray[AddrWidth];
    for (int i = int'(AddrWidth) - 1; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic ptr_t bin2gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Reset: one source, high from the start until both domains have seen it, then low for
  // ever. Each domain registers it at its own edges.
  // -----------------------------------------------------------------------------------------
  logic rst_src_q = 1'b1;
  logic wr_seen_rst_q = 1'b0;
  logic rd_seen_rst_q = 1'b0;

  always_ff @(posedge wr_clk_i) wr_rst_q <= rst_src_q;
  always_ff @(posedge rd_clk_i) rd_rst_q <= rst_src_q;
  always_ff @(posedge wr_clk_i) if (wr_rst_q) wr_seen_rst_q <= 1'b1;
  always_ff @(posedge rd_clk_i) if (rd_rst_q) rd_seen_rst_q <= 1'b1;
  always_ff @(posedge wr_clk_i) if (wr_seen_rst_q && rd_seen_rst_q) rst_src_q <= 1'b0;

  // Both domains have been reset: from here on the FIFO's state is consistent, while either
  // side is still in reset (its pointers at zero) and after.
  logic active;
  assign active = wr_seen_rst_q && rd_seen_rst_q;

  // -----------------------------------------------------------------------------------------
  // One tracked value: the push made when the write pointer equals an arbitrary constant
  // (pointers count modulo 2 x Depth, more than the occupancy, so the pop with the same
  // read pointer is that push's)
  // -----------------------------------------------------------------------------------------
  logic push;
  logic pop;
  ptr_t tracked_ptr;  // a flop without reset or initial value that keeps its value: the
                      // solver chooses it once
  logic [3:0] tracked_data_q;
  logic tracked_valid_q;

  assign push = wr_valid_i && wr_ready;
  assign pop  = rd_valid && rd_ready_i;

  always_ff @(posedge wr_clk_i) tracked_ptr <= tracked_ptr;

  always_ff @(posedge wr_clk_i) begin
    if (wr_rst_q) begin
      tracked_valid_q <= 1'b0;
    end else if (push && (dut.wr_bin_q == tracked_ptr)) begin
      tracked_data_q  <= wr_data_i;
      tracked_valid_q <= 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Properties
  // -----------------------------------------------------------------------------------------
  ptr_t occupancy;
  ptr_t rd_seen_by_wr;  // the read pointer as the write side sees it
  ptr_t wr_seen_by_rd;
  ptr_t rd_sync0;
  ptr_t wr_sync0;

  assign occupancy     = dut.wr_bin_q - dut.rd_bin_q;
  assign rd_seen_by_wr = gray2bin(dut.rd_gray_wr);
  assign wr_seen_by_rd = gray2bin(dut.wr_gray_rd);
  assign rd_sync0      = gray2bin(dut.i_sync_rd_ptr.sync_q[0]);
  assign wr_sync0      = gray2bin(dut.i_sync_wr_ptr.sync_q[0]);

  always_comb begin
    if (!rst_src_q) begin
      assert (wr_seen_rst_q && rd_seen_rst_q);
    end
    if (active) begin
      // No overflow, no underflow.
      assert (occupancy <= ptr_t'(Depth));
      if (push) begin
        assert (occupancy < ptr_t'(Depth));
      end
      if (pop) begin
        assert (occupancy != '0);
      end
      // Gray pointers are the codes of the binary pointers.
      assert (dut.wr_gray_q == bin2gray(dut.wr_bin_q));
      assert (dut.rd_gray_q == bin2gray(dut.rd_bin_q));
      // A synchronized pointer is an older value of its source. The read pointer and its
      // two copies in the write domain lie, in this order, in [write pointer - Depth, write
      // pointer]; the write pointer's copies in the read domain lie, in order, in [read
      // pointer, write pointer].
      assert ((dut.wr_bin_q - rd_seen_by_wr) <= ptr_t'(Depth));
      assert ((rd_sync0 - rd_seen_by_wr) <= (dut.rd_bin_q - rd_seen_by_wr));
      assert ((dut.rd_bin_q - rd_seen_by_wr) <= (dut.wr_bin_q - rd_seen_by_wr));
      assert ((wr_seen_by_rd - dut.rd_bin_q) <= (wr_sync0 - dut.rd_bin_q));
      assert ((wr_sync0 - dut.rd_bin_q) <= occupancy);
      // While the source is still high each domain that has seen it is in reset, and a
      // domain that has been in reset since its last edge holds its reset state.
      if (rst_src_q) begin
        assert (wr_rst_q && rd_rst_q);
      end
      if (wr_rst_q) begin
        assert (dut.wr_bin_q == '0 && dut.wr_gray_q == '0 && dut.i_sync_rd_ptr.sync_q == '0);
        assert (!tracked_valid_q);
      end
      if (rd_rst_q) begin
        assert (dut.rd_bin_q == '0 && dut.rd_gray_q == '0 && dut.i_sync_wr_ptr.sync_q == '0);
      end
      // Order: the tracked push is held while it has not been popped, and pops as the
      // value it was pushed with.
      if (tracked_valid_q && (ptr_t'(tracked_ptr - dut.rd_bin_q) < occupancy)) begin
        assert (dut.data_q[tracked_ptr[AddrWidth-1:0]] == tracked_data_q);
      end
      if (pop && tracked_valid_q && (dut.rd_bin_q == tracked_ptr)) begin
        assert (rd_data == tracked_data_q);
      end
    end
  end

endmodule
