// Simulation model of the ASAP7 platform macro fakeram7_2048x39 (2048 words of 39 bits, one port).
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  wh_asap7_macro_model_1p #(
      .Bits (39),
      .Words(2048)
  ) i_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
