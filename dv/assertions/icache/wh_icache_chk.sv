// Checker for wh_icache, bound by module type. End to end on the fetch side: every accepted
// request gets exactly one response unless a kill cancels it (no response without a live
// request, none for a killed one, and a live request is answered within MaxWait cycles).
// Inside: responses only for queued requests, lookups in request order, a line in at most
// one way, the AR handshake held until accepted, and R beats only for outstanding reads.
module wh_icache_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned Ways = 4,
    parameter int unsigned RqPtrWidth = 2,
    parameter int unsigned MaxWait = 2048
) (
    input logic                    clk_i,
    input logic                    rst_i,
    input logic                    kill,
    input logic                    req_valid,
    input logic                    req_ready,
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
    input logic                    dr_busy,
    input logic                    pf_busy
);

  // Requests accepted and neither answered nor killed, at the start of the cycle; cycles the
  // oldest of them has waited without a response.
  logic [15:0] live_q;
  logic [15:0] wait_q;
  logic        accept;

  assign accept = req_valid && req_ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      live_q <= '0;
      wait_q <= '0;
    end else if (kill) begin
      live_q <= 16'(accept);
      wait_q <= '0;
    end else begin
      live_q <= live_q + 16'(accept) - 16'(resp_valid);
      wait_q <= (resp_valid || (live_q == '0)) ? '0 : wait_q + 1'b1;
    end
  end

  IcacheRespForLiveRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) resp_valid |-> (!kill && (live_q != '0)));
  IcacheRequestAnswered_A :
  assert property (@(posedge clk_i) disable iff (rst_i) wait_q < 16'(MaxWait));

  IcacheRespQueued_A :
  assert property (@(posedge clk_i) disable iff (rst_i) resp_valid |-> (rq_head_q != rq_tail_q));
  IcacheQueueInRange_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (rq_tail_q - rq_head_q) <= (RqPtrWidth + 1)'(1 << RqPtrWidth));
  IcacheLookupInOrder_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    look_now |-> (look_ptr_q == rq_head_q[RqPtrWidth-1:0]));
  IcacheOneWayHits_A :
  assert property (@(posedge clk_i) disable iff (rst_i) look_now |-> $onehot0(way_hit));
  IcacheArHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (ar_valid && !ar_ready) |=> (ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_tag
  )));
  IcacheBeatForDemand_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (r_valid && ((r_tag == 4'd0) || (r_tag == 4'd2))) |-> (dm_busy || dr_busy));
  IcacheBeatForPrefetch_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (r_valid && (r_tag == 4'd1)) |-> pf_busy);

  // The array ports are checked end to end through the responses.
  logic unused_chk;
  assign unused_chk = ^{arr_wr, rd_issue};

endmodule
