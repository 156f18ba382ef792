// Simulation model of the ASAP7 platform macro fakeram7_128x64 (128 words of 64 bits, one port).
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  wh_asap7_macro_model_1p #(
      .Bits (64),
      .Words(128)
  ) i_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
