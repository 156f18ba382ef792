// Checker for wh_age_matrix, bound by module type: oldest_o is one-hot when any entry requests,
// zero otherwise, selects only a requesting entry, and no other requester is older than it;
// the stored relation is a strict total order (each entry has a distinct number of older
// entries, 0 to N-1: the form of transitivity that costs N x N per cycle); and each update
// follows the allocation rule (an allocated entry is younger than every entry not allocated
// with it, two allocated together are ordered by index, other pairs keep their order). The
// same properties are proved by SymbiYosys on a five-entry matrix (dv/formal).
module wh_age_matrix_chk #(
    parameter int unsigned N = 4
) (
    input logic                clk_i,
    input logic                rst_i,
    input logic [N-1:0]        alloc_i,
    input logic [N-1:0]        req_i,
    input logic [N-1:0]        oldest_o,
    input logic [N-1:0][N-1:0] older
);

  typedef logic [$clog2(N+1)-1:0] count_t;

  logic   [N-1:0] rank_seen;  // bit r: some entry has exactly r older entries
  logic   [N-1:0] beaten;  // bit a: a requester is older than entry a
  count_t [N-1:0] older_count;

  always_comb begin
    rank_seen = '0;
    for (int unsigned a = 0; a < N; a++) begin
      older_count[a] = '0;
      for (int unsigned b = 0; b < N; b++) begin
        older_count[a] = older_count[a] + count_t'(older[b][a]);
      end
      if (older_count[a] < count_t'(N)) begin
        rank_seen[older_count[a]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < N; a++) begin
      beaten[a] = 1'b0;
      for (int unsigned b = 0; b < N; b++) begin
        if (req_i[b] && older[b][a]) begin
          beaten[a] = 1'b1;
        end
      end
    end
  end

  // The previous cycle's order and allocation, and the pairs whose update follows the rule.
  logic [N-1:0][N-1:0] older_q;
  logic [N-1:0]        alloc_q;
  logic                rst_q;
  logic                alloc_rule_ok;

  always_ff @(posedge clk_i) begin
    older_q <= older;
    alloc_q <= alloc_i;
    rst_q   <= rst_i;
  end

  always_comb begin
    alloc_rule_ok = 1'b1;
    for (int unsigned a = 0; a < N; a++) begin
      for (int unsigned b = 0; b < N; b++) begin
        if (a != b) begin
          if (alloc_q[a] && alloc_q[b]) begin
            alloc_rule_ok &= (older[a][b] == (a < b));
          end else if (alloc_q[b]) begin
            alloc_rule_ok &= older[a][b];
          end else if (!alloc_q[a]) begin
            alloc_rule_ok &= (older[a][b] == older_q[a][b]);
          end
        end
      end
    end
  end

  AgeMatrixOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (|req_i) |-> $onehot(oldest_o));
  AgeMatrixNoneWithoutRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !(|req_i) |-> (oldest_o == '0));
  AgeMatrixOnlyRequester_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (oldest_o & ~req_i) == '0);
  AgeMatrixSelectOldest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (oldest_o & beaten) == '0);
  AgeMatrixTotalOrder_A :
  assert property (@(posedge clk_i) disable iff (rst_i) rank_seen == '1);

  AgeMatrixAllocRule_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !rst_q |-> alloc_rule_ok);

endmodule
