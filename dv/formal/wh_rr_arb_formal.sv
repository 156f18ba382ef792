// Formal harness of wh_rr_arb (N = 4): the properties of wh_rr_arb_chk as immediate
// assertions, plus the fairness bound: a requester that keeps requesting until its grant is
// accepted sees at most N - 1 accepted grants to others.
module wh_rr_arb_formal (
    input logic       clk_i,
    input logic       rst_i,
    input logic [3:0] req_i,
    input logic       advance_i
);

  localparam int unsigned N = 4;

  logic [N-1:0]      gnt;
  logic [N-1:0]      req_q;
  logic [N-1:0]      accepted_q;
  logic [N-1:0][2:0] waits_q;
  logic              init_q = 1'b1;
  logic [  1:0]      ptr;

  // Priority pointer: the lowest set bit of the arbiter's mask, 0 when the mask is clear.
  always_comb begin
    ptr = '0;
    for (int i = int'(N) - 1; i >= 0; i--) begin
      if (dut.mask_q[i]) ptr = 2'(i);
    end
  end

  wh_rr_arb #(
      .N(N)
  ) dut (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .advance_i(advance_i)
  );

  always_ff @(posedge clk_i) begin
    init_q     <= 1'b0;
    req_q      <= req_i;
    accepted_q <= advance_i ? gnt : '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (rst_i || !req_i[i] || (advance_i && gnt[i])) begin
        waits_q[i] <= '0;
      end else if (advance_i && (|gnt)) begin
        waits_q[i] <= waits_q[i] + 3'd1;
      end
    end
  end

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end
    // A requester holds its request until its grant is accepted.
    if (!init_q) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (req_q[i] && !accepted_q[i]) begin
          assume (req_i[i]);
        end
      end
    end
    if (!init_q && !rst_i) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      if (req_i != '0) begin
        assert (gnt != '0);
      end
      for (int unsigned i = 0; i < N; i++) begin
        assert (waits_q[i] < 3'(N));
      end
      // Invariants that make the proof inductive: the mask is a run of ones up to the top
      // bit, and a waiting requester's passes plus its distance from the pointer stay below N.
      assert (((dut.mask_q << 1) & ~dut.mask_q) == '0);
      for (int unsigned i = 0; i < N; i++) begin
        if (waits_q[i] != '0) begin
          assert (req_q[i] && !accepted_q[i]);
          assert (32'(waits_q[i]) + ((i + N - 32'(ptr)) % N) <= N - 1);
        end
      end
    end
  end

endmodule
