// Reset synchronizer: asynchronous assertion, synchronous release.
// Latency: rst_o rises as soon as rst_async_i rises (no clock needed) and falls on the
// Stages-th rising edge of clk_i after rst_async_i falls.
// Handshakes: none. This is the only cell with an asynchronous set; every register of the
// design samples rst_o synchronously.
module wh_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    // Reset from outside the clock domain, active high
    input  logic rst_async_i,
    // Reset synchronous to clk_i, active high
    output logic rst_o
);

  logic [Stages-1:0] sync_q;

  if (Stages < 2) begin : gen_stages_check
    $error("wh_rst_sync: Stages must be at least 2");
  end

  // The asynchronous set is intended: the reset must reach the domain while its clock is
  // stopped, and its release must be synchronous to avoid a recovery violation.
  always_ff @(posedge clk_i or posedge rst_async_i) begin
    if (rst_async_i) begin
      sync_q <= '1;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b0};
    end
  end

  assign rst_o = sync_q[Stages-1];

endmodule
