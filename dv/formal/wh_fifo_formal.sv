// Formal harness of wh_fifo (Depth 3, 4-bit data): the properties of wh_fifo_chk as immediate
// assertions, plus data order against a shift-register model of the same depth. The harness
// reads the FIFO's pointers and storage to state the inductive invariants.
module wh_fifo_formal (
    input logic       clk_i,
    input logic       rst_i,
    input logic       flush_i,
    input logic       push_valid_i,
    input logic [3:0] push_data_i,
    input logic       pop_ready_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned PtrWidth = $clog2(Depth);

  logic                   push_ready;
  logic                   pop_valid;
  logic [       3:0]      pop_data;
  logic [PtrWidth:0]      count;
  logic [ Depth-1:0][3:0] model_q;
  logic [PtrWidth:0]      model_count_q;
  logic                   push;
  logic                   pop;
  logic                   init_q = 1'b1;

  wh_fifo #(
      .T    (logic [3:0]),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign push = push_valid_i && push_ready && !flush_i;
  assign pop  = pop_valid && pop_ready_i && !flush_i;

  // Model: entry 0 is the oldest.
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (rst_i || flush_i) begin
      model_count_q <= '0;
    end else begin
      if (pop) begin
        for (int unsigned i = 0; i + 1 < Depth; i++) model_q[i] <= model_q[i+1];
      end
      if (push) begin
        model_q[model_count_q-(PtrWidth+1)'(pop)] <= push_data_i;
      end
      model_count_q <= model_count_q + (PtrWidth + 1)'(push) - (PtrWidth + 1)'(pop);
    end
  end

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end
    if (!init_q && !rst_i) begin
      assert (count <= (PtrWidth + 1)'(Depth));
      assert (count == model_count_q);
      assert (push_ready == (count != (PtrWidth + 1)'(Depth)));
      assert (pop_valid == (count != '0));
      if (pop_valid) begin
        assert (pop_data == model_q[0]);
      end
      // Invariants that make the proof inductive: the pointers are in range and apart by the
      // occupancy, and every held entry equals the model's entry of the same age.
      assert (dut.rd_ptr_q < PtrWidth'(Depth));
      assert (dut.wr_ptr_q < PtrWidth'(Depth));
      assert ((32'(dut.rd_ptr_q) + 32'(count)) % Depth == 32'(dut.wr_ptr_q));
      for (int unsigned k = 0; k < Depth; k++) begin
        if (k < 32'(count)) begin
          assert (dut.data_q[(32'(dut.rd_ptr_q)+k)%Depth] == model_q[k]);
        end
      end
    end
  end

endmodule
