// One ASAP7 1R1W memory macro, chosen by MacroIdx (the order of wh_asap7_pkg).
// Latency: read data one cycle after re_i. Both ports share clk_i; the write mask is all ones.
// Handshakes: none; one read and one write per cycle.
module wh_asap7_regfile_2p #(
    parameter  int unsigned MacroIdx  = 0,
    localparam int unsigned Width     = wh_asap7_pkg::macro2p_width(MacroIdx),
    localparam int unsigned Depth     = wh_asap7_pkg::macro2p_depth(MacroIdx),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    // Read port
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    // Write port
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  if (MacroIdx >= wh_asap7_pkg::NumMacros2p) begin : gen_idx_check
    $error("wh_asap7_regfile_2p: MacroIdx out of range");
  end

  case (MacroIdx)
    0: begin : gen_fakeregfile_128x64
      fakeregfile_128x64 i_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}})
      );
    end
    1: begin : gen_fakeregfile_32x46
      fakeregfile_32x46 i_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}})
      );
    end
    default:
    begin : gen_fakeregfile_64x64
      fakeregfile_64x64 i_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}})
      );
    end
  endcase

endmodule
