// Checker for wh_biu_id_table, bound by module type: an ID is allocated only when one is
// free and only if it is not busy, and every response that releases an ID names a busy one
// (a response on an idle ID would be misrouted: it is a slave protocol error).
module wh_biu_id_table_chk #(
    parameter int unsigned NumIds  = 8,
    parameter int unsigned IdWidth = 3
) (
    input logic               clk_i,
    input logic               rst_i,
    input logic               alloc_i,
    input logic               alloc_ok_o,
    input logic [IdWidth-1:0] alloc_id_o,
    input logic               release_i,
    input logic [IdWidth-1:0] release_id_i,
    input logic [ NumIds-1:0] busy_q
);

  BiuIdAllocFree_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (alloc_i && alloc_ok_o) |-> !busy_q[alloc_id_o]);
  BiuIdReleaseBusy_A :
  assert property (@(posedge clk_i) disable iff (rst_i) release_i |-> busy_q[release_id_i]);
  BiuIdOkWhenFree_A :
  assert property (@(posedge clk_i) disable iff (rst_i) alloc_ok_o == !(&busy_q));

endmodule
