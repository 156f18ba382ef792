// Flop-chain synchronizer for single-bit levels and Gray-coded buses crossing into clk_i.
// Latency: q_o follows d_i after Stages rising edges of clk_i.
// Handshakes: none. Only signals of which at most one bit changes per source cycle (levels,
// Gray-coded pointers) may cross through it.
module wh_sync #(
    parameter int unsigned             Width      = 1,
    parameter int unsigned             Stages     = 2,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_i,
    // Asynchronous input
    input  logic [Width-1:0] d_i,
    // Synchronized output
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] sync_q;

  if (Stages < 2) begin : gen_stages_check
    $error("wh_sync: Stages must be at least 2");
  end
  if (Width < 1) begin : gen_width_check
    $error("wh_sync: Width must be at least 1");
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
