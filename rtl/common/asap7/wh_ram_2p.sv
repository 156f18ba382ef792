// Synchronous 1R1W RAM, ASAP7 mapping (same ports and timing as the behavioural model).
// Latency: read data appear in the cycle after re_i and hold until the next read; a read and
// a write of the same address in one cycle return the old contents. wh_asap7_pkg::best_macro
// chooses flops or a tiling of a 1R1W macro: the upper address bits select a row of macros
// for each port, and a hold register keeps the last read word.
module wh_ram_2p #(
    parameter  int unsigned Width     = 32,
    parameter  int unsigned Depth     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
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

  import wh_asap7_pkg::*;

  if (Width < 1 || Depth < 2) begin : gen_shape_check
    $error("wh_ram_2p: Width must be at least 1 and Depth at least 2");
  end

  localparam int unsigned Macro = best_macro(1'b1, Width, Depth);

  if (Macro == NoMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end else begin : gen_macros
    localparam int unsigned MacroWidth = cand_width(Macro);
    localparam int unsigned MacroDepth = cand_depth(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ceil_div(Depth, MacroDepth);
    localparam int unsigned Cols = ceil_div(Width, MacroWidth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;

    logic [PadWidth-1:0]               wdata_pad;
    logic [    Rows-1:0][PadWidth-1:0] row_rdata;
    logic [RowWidth-1:0]               read_row;
    logic [RowWidth-1:0]               write_row;

    assign wdata_pad = PadWidth'(wdata_i);
    if (Rows > 1) begin : gen_row_sel
      assign read_row  = raddr_i[AddrWidth-1:MacroAddrW];
      assign write_row = waddr_i[AddrWidth-1:MacroAddrW];
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_re;
      logic row_we;
      assign row_re = re_i && (read_row == RowWidth'(r));
      assign row_we = we_i && (write_row == RowWidth'(r));
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        wh_asap7_regfile_2p #(
            .MacroIdx(Macro - NumMacros1p)
        ) i_regfile (
            .clk_i  (clk_i),
            .re_i   (row_re),
            .raddr_i(raddr_i[MacroAddrW-1:0]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .we_i   (row_we),
            .waddr_i(waddr_i[MacroAddrW-1:0]),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth])
        );
      end
    end

    wh_asap7_read_hold #(
        .Width   (Width),
        .Rows    (Rows),
        .PadWidth(PadWidth)
    ) i_read_hold (
        .clk_i      (clk_i),
        .read_i     (re_i),
        .row_i      (read_row),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );
  end

endmodule
