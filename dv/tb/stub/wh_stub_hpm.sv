// Stand-in counters of the stub core: mcycle and minstret under the names the bench reads.
module wh_stub_hpm (
    input logic       clk_i,
    input logic       rst_i,
    input logic [2:0] instret_i
);
  logic [63:0] mcycle_q;
  logic [63:0] minstret_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mcycle_q   <= '0;
      minstret_q <= '0;
    end else begin
      mcycle_q   <= mcycle_q + 64'd1;
      minstret_q <= minstret_q + 64'(instret_i);
    end
  end
endmodule
