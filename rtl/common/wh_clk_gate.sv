// Clock gate, behavioural model: clk_o pulses with clk_i in the cycles where en_i or
// test_en_i was high before the rising edge.
// Latency: the enable is captured by a latch transparent while clk_i is low, so a change of
// en_i affects the next high phase of clk_i and clk_o never glitches.
// Technology: the synthesis file list replaces this file by rtl/common/asap7/wh_clk_gate.sv,
// which instantiates the platform's integrated clock-gating cell.
module wh_clk_gate (
    input  logic clk_i,
    // Functional enable, sampled before the rising edge of clk_i
    input  logic en_i,
    // Scan enable: forces the clock on
    input  logic test_en_i,
    // Gated clock
    output logic clk_o
);

  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;

endmodule
