// Behavioural model of an ASAP7 1R1W fakeregfile macro, for simulation of a netlist.
// Latency: with ren_in high the word at raddr_in appears on rdata_out after the edge of rclk
// (the old contents when the same word is written in that cycle); with ren_in low rdata_out
// holds. A write stores the bits of wdata_in selected by wmask_in at the edge of wclk.
module wh_asap7_macro_model_2p #(
    parameter int unsigned Bits  = 64,
    parameter int unsigned Words = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Words)-1:0] raddr_in,
    output logic [         Bits-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Words)-1:0] waddr_in,
    input  logic [         Bits-1:0] wdata_in,
    input  logic [         Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem_q[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
