// Behavioural model of an ASAP7 single-port fakeram macro, for simulation of a netlist.
// Latency: on a cycle with ce high the addressed word is read (the old contents on a write)
// and appears on rd_out after the edge; with ce low rd_out holds. A write stores wd_in.
module wh_asap7_macro_model_1p #(
    parameter int unsigned Bits  = 32,
    parameter int unsigned Words = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Words)-1:0] addr_in,
    input  logic [         Bits-1:0] wd_in,
    output logic [         Bits-1:0] rd_out
);

  logic [Bits-1:0] mem_q[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
