// One-hot multiplexer: AND-OR selection of data_i by a one-hot sel_i.
// Latency: combinational.
// Handshakes: none. An all-zero sel_i gives zero; sel_i with several bits set gives the OR of
// the selected inputs (the callers assert one-hot).
module wh_onehot_mux #(
    parameter type         T = logic [31:0],
    parameter int unsigned N = 2
) (
    input  logic [N-1:0] sel_i,
    input  T             data_i[N],
    output T             data_o
);

  localparam int unsigned Bits = $bits(T);

  logic [Bits-1:0] data_or;

  if (N < 1) begin : gen_n_check
    $error("wh_onehot_mux: N must be at least 1");
  end

  always_comb begin
    data_or = '0;
    for (int unsigned i = 0; i < N; i++) begin
      data_or = data_or | ({Bits{sel_i[i]}} & Bits'(data_i[i]));
    end
  end

  assign data_o = T'(data_or);

endmodule
