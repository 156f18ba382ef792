// Read-data hold for a RAM tiled from ASAP7 macros: steers the read word from the row of
// macros that was read and keeps it until the next read.
// Latency: read_i and row_i are the request of cycle T; rdata_o carries the word from T+1 on.
// A macro drives its output on a write cycle and leaves it undefined while disabled, so the
// word is captured in hold_q after the read and shown from there until the next read. The two
// flops that steer the output have no reset: rdata_o is undefined until the first read, as the
// wrapper specification allows.
module wh_asap7_read_hold #(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned Rows     = 2,
    parameter  int unsigned PadWidth = 32,
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
    input  logic                              clk_i,
    // Read request of this cycle and its row of macros
    input  logic                              read_i,
    input  logic [RowWidth-1:0]               row_i,
    // Outputs of every row of macros
    input  logic [    Rows-1:0][PadWidth-1:0] row_rdata_i,
    output logic [   Width-1:0]               rdata_o
);

  logic [RowWidth-1:0] read_row_q;
  logic                read_fresh_q;
  logic [   Width-1:0] hold_q;
  logic [   Width-1:0] read_word;

  if (PadWidth < Width) begin : gen_width_check
    $error("wh_asap7_read_hold: PadWidth must cover Width");
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_row_q <= row_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_fresh_q <= read_i;
  end

  assign read_word = Width'(row_rdata_i[read_row_q]);

  always_ff @(posedge clk_i) begin
    if (read_fresh_q) begin
      hold_q <= read_word;
    end
  end

  assign rdata_o = read_fresh_q ? read_word : hold_q;

endmodule
