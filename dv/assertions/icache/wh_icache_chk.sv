// Checker for wh_icache, bound by module type: responses only for queued requests and never
// in a kill cycle, lookups in request order, a line in at most one way, no array read in a
// write cycle, the AR handshake held until accepted, and R beats only for outstanding reads.
module wh_icache_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned Ways = 4,
    parameter int unsigned RqPtrWidth = 2
) (
    input logic                    clk_i,
    input logic                    rst_i,
    input logic                    kill,
    input logic                    resp_valid,
    input logic   [  RqPtrWidth:0] rq_head_q,
    input logic   [  RqPtrWidth:0] rq_tail_q,
    input logic                    look_now,
    input logic   [RqPtrWidth-1:0] look_ptr_q,
    input logic   [      Ways-1:0] way_hit,
    input logic                    arr_wr,
    input logic                    rd_issue,
    input logic                    ar_valid,
    input logic                    ar_ready,
    input paddr_t                  ar_addr,
    input logic   [           3:0] ar_tag,
    input logic                    r_valid,
    input logic   [           3:0] r_tag,
    input logic                    dm_busy,
    input logic                    pf_busy
);

  IcacheRespQueued_A :
  assert property (@(posedge clk_i) disable iff (rst_i) resp_valid |-> (rq_head_q != rq_tail_q));
  IcacheNoRespOnKill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) kill |-> !resp_valid);
  IcacheQueueInRange_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (rq_tail_q - rq_head_q) <= (RqPtrWidth + 1)'(1 << RqPtrWidth));
  IcacheLookupInOrder_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    look_now |-> (look_ptr_q == rq_head_q[RqPtrWidth-1:0]));
  IcacheOneWayHits_A :
  assert property (@(posedge clk_i) disable iff (rst_i) look_now |-> $onehot0(way_hit));
  IcacheNoReadOnWrite_A :
  assert property (@(posedge clk_i) disable iff (rst_i) arr_wr |-> !rd_issue);
  IcacheArHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (ar_valid && !ar_ready) |=> (ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_tag
  )));
  IcacheBeatForDemand_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (r_valid && (r_tag == 4'd0)) |-> dm_busy);
  IcacheBeatForPrefetch_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (r_valid && (r_tag == 4'd1)) |-> pf_busy);

endmodule
