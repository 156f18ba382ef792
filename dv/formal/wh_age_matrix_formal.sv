// Formal harness of wh_age_matrix (N = 5). Proved: the stored relation is a strict total order
// at every step (irreflexive by construction, antisymmetric by its one flop per pair, and
// transitive); each update follows the allocation rule against the harness's registered copy of
// the previous order (an allocated entry becomes younger than every entry not allocated with
// it, two entries allocated together are ordered by index, other pairs keep their order); and
// the select is one-hot when an entry requests, zero otherwise, and picks a requester that no
// other requester is older than. The same properties run as concurrent SVA in the Verilator
// benches through wh_age_matrix_chk.
module wh_age_matrix_formal (
    input logic       clk_i,
    input logic       rst_i,
    input logic [4:0] alloc_i,
    input logic [4:0] req_i
);

  localparam int unsigned N = 5;

  logic [N-1:0]        oldest;
  logic [N-1:0][N-1:0] older_prev_q;
  logic [N-1:0]        alloc_prev_q;
  logic                check_step_q = 1'b0;
  logic                init_q = 1'b1;

  wh_age_matrix #(
      .N(N)
  ) dut (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .alloc_i (alloc_i),
      .req_i   (req_i),
      .oldest_o(oldest)
  );

  always_ff @(posedge clk_i) begin
    init_q       <= 1'b0;
    check_step_q <= !rst_i;
    older_prev_q <= dut.older;
    alloc_prev_q <= alloc_i;
  end

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end
    if (!init_q) begin
      // Strict total order.
      for (int unsigned a = 0; a < N; a++) begin
        assert (!dut.older[a][a]);
        for (int unsigned b = 0; b < N; b++) begin
          if (a != b) begin
            assert (dut.older[a][b] != dut.older[b][a]);
          end
          for (int unsigned c = 0; c < N; c++) begin
            if (dut.older[a][b] && dut.older[b][c]) begin
              assert (dut.older[a][c]);
            end
          end
        end
      end
      // The update of the last step follows the allocation rule.
      if (check_step_q) begin
        for (int unsigned a = 0; a < N; a++) begin
          for (int unsigned b = 0; b < N; b++) begin
            if (a != b) begin
              if (alloc_prev_q[a] && alloc_prev_q[b]) begin
                assert (dut.older[a][b] == (a < b));
              end else if (alloc_prev_q[b]) begin
                assert (dut.older[a][b]);
              end else if (!alloc_prev_q[a]) begin
                assert (dut.older[a][b] == older_prev_q[a][b]);
              end
            end
          end
        end
      end
      // Select: one-hot among the requesters, none older than it.
      assert ((req_i == '0) == (oldest == '0));
      assert ((oldest & (oldest - 1'b1)) == '0);
      assert ((oldest & ~req_i) == '0);
      for (int unsigned a = 0; a < N; a++) begin
        for (int unsigned b = 0; b < N; b++) begin
          if (oldest[a] && req_i[b] && (a != b)) begin
            assert (dut.older[a][b]);
          end
        end
      end
    end
  end

endmodule
