// Checker for wh_biu's read-after-write ordering, bound by module type, on the AXI port
// (system clock): an AR is never handshaken for a 64-byte line while a write burst of that
// line has had its AW handshake and not yet its B handshake, since the slave need not make
// the write visible before B. Open writes are tracked per AXI write ID. Its reset is the
// AXI-side half's reset: a reset of either domain drops the transfers in flight.
module wh_biu_order_chk #(
    parameter int unsigned IdWidth   = 3,
    parameter int unsigned AddrWidth = 40
) (
    input logic                 sys_clk_i,
    input logic                 sys_rst_i,
    input logic                 axi_aw_valid_o,
    input logic                 axi_aw_ready_i,
    input logic [  IdWidth-1:0] axi_aw_id_o,
    input logic [AddrWidth-1:0] axi_aw_addr_o,
    input logic                 axi_b_valid_i,
    input logic                 axi_b_ready_o,
    input logic [  IdWidth-1:0] axi_b_id_i,
    input logic                 axi_ar_valid_o,
    input logic                 axi_ar_ready_i,
    input logic [AddrWidth-1:0] axi_ar_addr_o
);

  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned LineLsb = 6;

  logic [NumIds-1:0]                      open_q;
  logic [NumIds-1:0][AddrWidth-1:LineLsb] line_q;
  logic                                   ar_hits_open;

  always_ff @(posedge sys_clk_i) begin
    if (sys_rst_i) begin
      open_q <= '0;
    end else begin
      if (axi_b_valid_i && axi_b_ready_o) begin
        open_q[axi_b_id_i] <= 1'b0;
      end
      if (axi_aw_valid_o && axi_aw_ready_i) begin
        open_q[axi_aw_id_o] <= 1'b1;
        line_q[axi_aw_id_o] <= axi_aw_addr_o[AddrWidth-1:LineLsb];
      end
    end
  end

  always_comb begin
    ar_hits_open = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      if (open_q[i] && (line_q[i] == axi_ar_addr_o[AddrWidth-1:LineLsb])) begin
        ar_hits_open = 1'b1;
      end
    end
  end

  BiuReadAfterWriteB_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    (axi_ar_valid_o && axi_ar_ready_i) |-> !ar_hits_open);

endmodule
