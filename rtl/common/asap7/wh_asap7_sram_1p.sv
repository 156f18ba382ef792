// One ASAP7 single-port memory macro, chosen by MacroIdx (the order of wh_asap7_pkg).
// Latency: read data one cycle after ce_i with we_i low. The macro also drives its output on
// a write cycle and leaves it undefined while ce_i is low; wh_ram_1p holds the last read.
// Handshakes: none; one access per cycle.
module wh_asap7_sram_1p #(
    parameter  int unsigned MacroIdx  = 0,
    localparam int unsigned Width     = wh_asap7_pkg::macro1p_width(MacroIdx),
    localparam int unsigned Depth     = wh_asap7_pkg::macro1p_depth(MacroIdx),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  if (MacroIdx >= wh_asap7_pkg::NumMacros1p) begin : gen_idx_check
    $error("wh_asap7_sram_1p: MacroIdx out of range");
  end

  case (MacroIdx)
    0: begin : gen_fakeram7_128x64
      fakeram7_128x64 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : gen_fakeram7_2048x39
      fakeram7_2048x39 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : gen_fakeram7_256x256
      fakeram7_256x256 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : gen_fakeram7_256x32
      fakeram7_256x32 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : gen_fakeram7_256x34
      fakeram7_256x34 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : gen_fakeram7_64x21
      fakeram7_64x21 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : gen_fakeram7_64x25
      fakeram7_64x25 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : gen_fakeram7_64x256
      fakeram7_64x256 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    8: begin : gen_fakeram7_64x28
      fakeram7_64x28 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    9: begin : gen_fakeram_256x128
      fakeram_256x128 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    10: begin : gen_fakeram_256x64
      fakeram_256x64 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    11: begin : gen_fakeram_32x46
      fakeram_32x46 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    12: begin : gen_fakeram_512x8
      fakeram_512x8 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    13: begin : gen_fakeram_64x20
      fakeram_64x20 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : gen_fakeram_64x22
      fakeram_64x22 i_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endcase

endmodule
