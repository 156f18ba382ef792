// Clock gate, ASAP7 mapping: the platform's integrated clock-gating cell (a latch on the
// enable, transparent while CLK is low, ANDed with CLK). Same ports and timing as the
// behavioural model in rtl/common/wh_clk_gate.sv.
module wh_clk_gate (
    input  logic clk_i,
    // Functional enable, sampled before the rising edge of clk_i
    input  logic en_i,
    // Scan enable: forces the clock on
    input  logic test_en_i,
    // Gated clock
    output logic clk_o
);

  ICGx1_ASAP7_75t_R i_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

endmodule
