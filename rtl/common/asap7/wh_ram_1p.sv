// Synchronous single-port RAM, ASAP7 mapping (same ports and timing as the behavioural model).
// Latency: read data appear in the cycle after en_i with we_i low and hold until the next
// read. wh_asap7_pkg::best_macro chooses flops or a macro: a single-port macro, or a 1R1W
// macro with the one address on both ports (read enabled on reads, write on writes). The
// upper address bits select a row of macros, the columns share the row's address, and a hold
// register keeps the last read word because a macro changes its output on a write and leaves
// it undefined while disabled.
module wh_ram_1p #(
    parameter  int unsigned Width     = 32,
    parameter  int unsigned Depth     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  import wh_asap7_pkg::*;

  if (Width < 1 || Depth < 2) begin : gen_shape_check
    $error("wh_ram_1p: Width must be at least 1 and Depth at least 2");
  end

  localparam int unsigned Macro = best_macro(1'b0, Width, Depth);

  if (Macro == NoMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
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

    logic [  PadWidth-1:0]               wdata_pad;
    logic [      Rows-1:0][PadWidth-1:0] row_rdata;
    logic [MacroAddrW-1:0]               macro_addr;
    logic [  RowWidth-1:0]               row;

    assign wdata_pad  = PadWidth'(wdata_i);
    assign macro_addr = addr_i[MacroAddrW-1:0];
    if (Rows > 1) begin : gen_row_sel
      assign row = addr_i[AddrWidth-1:MacroAddrW];
    end else begin : gen_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_ce;
      assign row_ce = en_i && (row == RowWidth'(r));
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        if (is_regfile(Macro)) begin : gen_regfile
          wh_asap7_regfile_2p #(
              .MacroIdx(Macro - NumMacros1p)
          ) i_regfile (
              .clk_i  (clk_i),
              .re_i   (row_ce && !we_i),
              .raddr_i(macro_addr),
              .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .we_i   (row_ce && we_i),
              .waddr_i(macro_addr),
              .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_sram
          wh_asap7_sram_1p #(
              .MacroIdx(Macro)
          ) i_sram (
              .clk_i  (clk_i),
              .ce_i   (row_ce),
              .we_i   (we_i),
              .addr_i (macro_addr),
              .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
              .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    wh_asap7_read_hold #(
        .Width   (Width),
        .Rows    (Rows),
        .PadWidth(PadWidth)
    ) i_read_hold (
        .clk_i      (clk_i),
        .read_i     (en_i && !we_i),
        .row_i      (row),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );
  end

endmodule
