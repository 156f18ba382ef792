// Checker for wh_biu's AXI IDs, bound by module type, on the AXI port (system clock): the
// master never has two transactions of one ID in flight, and the stale flag that goes with
// each response into its FIFO is set exactly when the response's ID is not in flight. A read
// ID is in flight from its AR handshake to the end of its burst (RLAST, or the beat that
// completes AxLEN + 1, whichever comes first), a write ID from its AW handshake to its B
// handshake; both are tracked here from the handshakes. Its reset is the AXI-side half's.
module wh_biu_axi_id_chk #(
    parameter int unsigned IdWidth = 3
) (
    input logic               sys_clk_i,
    input logic               sys_rst_i,
    input logic               axi_ar_valid_o,
    input logic               axi_ar_ready_i,
    input logic [IdWidth-1:0] axi_ar_id_o,
    input logic [        7:0] axi_ar_len_o,
    input logic               axi_aw_valid_o,
    input logic               axi_aw_ready_i,
    input logic [IdWidth-1:0] axi_aw_id_o,
    input logic               axi_r_valid_i,
    input logic               axi_r_ready_o,
    input logic [IdWidth-1:0] axi_r_id_i,
    input logic               axi_r_last_i,
    input logic               r_stale,
    input logic               axi_b_valid_i,
    input logic               axi_b_ready_o,
    input logic [IdWidth-1:0] axi_b_id_i,
    input logic               b_stale
);

  localparam int unsigned NumIds = 1 << IdWidth;

  logic        [NumIds-1:0] rd_open;
  logic        [NumIds-1:0] wr_open;
  int unsigned              rd_beats[NumIds];
  int unsigned              rd_len  [NumIds];
  logic                     ar_fire;
  logic                     aw_fire;
  logic                     r_fire;
  logic                     b_fire;

  assign ar_fire = axi_ar_valid_o && axi_ar_ready_i;
  assign aw_fire = axi_aw_valid_o && axi_aw_ready_i;
  assign r_fire  = axi_r_valid_i && axi_r_ready_o;
  assign b_fire  = axi_b_valid_i && axi_b_ready_o;

  // A response is judged by the state before the request handshakes of its cycle.
  always @(posedge sys_clk_i) begin
    if (sys_rst_i) begin
      rd_open <= '0;
      wr_open <= '0;
    end else begin
      if (r_fire && rd_open[axi_r_id_i]) begin
        if (axi_r_last_i || (rd_beats[axi_r_id_i] == rd_len[axi_r_id_i])) begin
          rd_open[axi_r_id_i] <= 1'b0;
        end
        rd_beats[axi_r_id_i] <= rd_beats[axi_r_id_i] + 1;
      end
      if (b_fire) begin
        wr_open[axi_b_id_i] <= 1'b0;
      end
      if (ar_fire) begin
        rd_open[axi_ar_id_o]  <= 1'b1;
        rd_beats[axi_ar_id_o] <= 0;
        rd_len[axi_ar_id_o]   <= int'(axi_ar_len_o);
      end
      if (aw_fire) begin
        wr_open[axi_aw_id_o] <= 1'b1;
      end
    end
  end

  BiuArIdNotInFlight_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i) ar_fire |-> !rd_open[axi_ar_id_o]);
  BiuAwIdNotInFlight_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i) aw_fire |-> !wr_open[axi_aw_id_o]);
  BiuRStaleFlag_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    r_fire |-> (r_stale == !rd_open[axi_r_id_i]));
  BiuBStaleFlag_A :
  assert property (@(posedge sys_clk_i) disable iff (sys_rst_i)
    b_fire |-> (b_stale == !wr_open[axi_b_id_i]));

endmodule
