// Resets of the two halves of a dual-clock FIFO (wh_async_fifo) between clock domains A and
// B: each half is held in reset by its own domain's reset and by the other domain's, which
// crosses as a level through a wh_sync of the half's domain (held one while that domain is in
// reset). A reset of either domain alone so empties both halves and leaves the FIFO
// consistent. The user also keeps its own side of the FIFO idle while rst_a_o or rst_b_o is
// high.
// Latency: the other domain's reset, and its release, reach a half two edges of the half's
// clock later; each reset must last at least eight cycles of the slower clock (integration
// guide, "Clocks and resets") for the level to cross.
module wh_fifo_rst (
    // Domain A
    input  logic clk_a_i,
    input  logic rst_a_i,
    output logic rst_a_o,  // reset of domain A's halves
    // Domain B
    input  logic clk_b_i,
    input  logic rst_b_i,
    output logic rst_b_o   // reset of domain B's halves
);

  logic b_rst_in_a;  // rst_b_i as a level in domain A
  logic a_rst_in_b;  // rst_a_i as a level in domain B

  wh_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) i_b_rst_in_a (
      .clk_i(clk_a_i),
      .rst_i(rst_a_i),
      .d_i  (rst_b_i),
      .q_o  (b_rst_in_a)
  );

  wh_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) i_a_rst_in_b (
      .clk_i(clk_b_i),
      .rst_i(rst_b_i),
      .d_i  (rst_a_i),
      .q_o  (a_rst_in_b)
  );

  assign rst_a_o = rst_a_i || b_rst_in_a;
  assign rst_b_o = rst_b_i || a_rst_in_b;

endmodule
