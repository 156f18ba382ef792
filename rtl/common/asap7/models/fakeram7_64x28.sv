// Simulation model of the ASAP7 platform macro fakeram7_64x28 (64 words of 28 bits, one port).
module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  wh_asap7_macro_model_1p #(
      .Bits (28),
      .Words(64)
  ) i_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
