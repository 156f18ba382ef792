// Checker for wh_fifo, bound to every instance by module type: no push when full, no pop when
// empty, occupancy within Depth, valid and ready consistent with the occupancy.
module wh_fifo_chk #(
    parameter int unsigned Depth    = 4,
    parameter int unsigned PtrWidth = 2
) (
    input logic              clk_i,
    input logic              rst_i,
    input logic              flush_i,
    input logic              push_valid_i,
    input logic              push_ready_o,
    input logic              pop_valid_o,
    input logic              pop_ready_i,
    input logic [PtrWidth:0] count_q
);

  localparam logic [PtrWidth:0] Full = (PtrWidth + 1)'(Depth);

  FifoNoPushWhenFull_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (count_q == Full) |-> !push_ready_o);
  FifoNoPopWhenEmpty_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (count_q == '0) |-> !pop_valid_o);
  FifoCountInRange_A :
  assert property (@(posedge clk_i) disable iff (rst_i) count_q <= Full);
  FifoValidWhenOccupied_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (count_q != '0) |-> pop_valid_o);
  FifoReadyWhenRoom_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (count_q != Full) |-> push_ready_o);
  FifoCountStep_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (!flush_i && push_valid_i && push_ready_o && !(pop_valid_o && pop_ready_i)) |=>
    (count_q == $past(
      count_q
  ) + 1'b1));

endmodule
