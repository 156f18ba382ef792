// Simulation model of the ASAP7 platform macro fakeram_32x46 (32 words of 46 bits, one port).
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  wh_asap7_macro_model_1p #(
      .Bits (46),
      .Words(32)
  ) i_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
