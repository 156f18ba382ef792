// Age matrix: selects the oldest requesting entry among N, by allocation order.
// Latency: oldest_o is combinational from req_i and the stored order; alloc_i takes effect in
// the next cycle.
// Handshakes: alloc_i marks the entries written this cycle. Each becomes younger than every
// entry not allocated this cycle; entries allocated in the same cycle are ordered by index,
// lower is older. After reset the order is the index order. oldest_o is one-hot when req_i
// has a bit set and zero otherwise.
module wh_age_matrix #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_i,
    input  logic [N-1:0] alloc_i,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] oldest_o
);

  // One flop per unordered pair {i, j}, i < j: set when i is older than j.
  localparam int unsigned Pairs = (N > 1) ? N * (N - 1) / 2 : 1;

  function automatic int unsigned pair_idx(int unsigned i, int unsigned j);
    return i * N - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  logic [Pairs-1:0] i_older_q;
  logic [Pairs-1:0] i_older_d;
  // older[a][b]: entry a is older than entry b (the full matrix, derived from the pairs).
  logic [N-1:0][N-1:0] older;

  if (N < 2) begin : gen_n_check
    $error("wh_age_matrix: N must be at least 2");
  end

  for (genvar i = 0; i < N; i++) begin : gen_row
    assign older[i][i] = 1'b0;
    for (genvar j = i + 1; j < N; j++) begin : gen_col
      localparam int unsigned K = pair_idx(i, j);
      assign older[i][j] = i_older_q[K];
      assign older[j][i] = !i_older_q[K];
      // An allocated entry is younger than every entry not allocated with it; of two entries
      // allocated together the lower index is older.
      always_comb begin
        i_older_d[K] = i_older_q[K];
        if (alloc_i[i] && alloc_i[j]) begin
          i_older_d[K] = 1'b1;
        end else if (alloc_i[i]) begin
          i_older_d[K] = 1'b0;
        end else if (alloc_i[j]) begin
          i_older_d[K] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      i_older_q <= '1;
    end else begin
      i_older_q <= i_older_d;
    end
  end

  // An entry is the oldest requester when no requesting entry is older than it.
  for (genvar i = 0; i < N; i++) begin : gen_select
    logic [N-1:0] older_req;
    for (genvar j = 0; j < N; j++) begin : gen_older_req
      assign older_req[j] = req_i[j] && older[j][i];
    end
    assign oldest_o[i] = req_i[i] && !(|older_req);
  end

endmodule
