// Priority encoder: the lowest set bit of req_i.
// Latency: combinational.
// Handshakes: none. onehot_o and idx_o are zero when no bit is set (valid_o low).
module wh_prio_enc #(
    parameter  int unsigned N        = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] req_i,
    output logic [       N-1:0] onehot_o,
    output logic [IdxWidth-1:0] idx_o,
    output logic                valid_o
);

  if (N < 1) begin : gen_n_check
    $error("wh_prio_enc: N must be at least 1");
  end

  localparam logic [N-1:0] One = 1;

  // req & -req isolates the lowest set bit.
  assign onehot_o = req_i & (~req_i + One);
  assign valid_o  = |req_i;

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot_o[i]) begin
        idx_o = idx_o | IdxWidth'(i);
      end
    end
  end

endmodule
