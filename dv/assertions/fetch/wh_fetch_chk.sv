// Checker for wh_fetch, bound by module type: the decode handshake (contiguous valid bits, an
// offered group holds until taken or flushed), the FTQ pointer order and the liveness of the
// entries that redirects, training and commit name, the I-cache request credits, no request
// in a commit redirect's cycle, the MOP lookup one cycle after each request,
// the drop marks of guessed requests (one per request in flight), and the block queue and
// fetch buffer occupancy.
module wh_fetch_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
#(
    parameter int unsigned BqDepth = 4
) (
    input logic                                clk_i,
    input logic                                rst_i,
    // Decode handshake
    input logic        [       FetchWidth-1:0] fetch_valid,
    input fetch_slot_t [       FetchWidth-1:0] fetch_slot,
    input logic                                fetch_ready,
    input redirect_t                           redirect,
    input logic                                br_valid,
    input ftq_idx_t                            br_ftq_idx,
    input logic                                dec_valid,
    input ftq_idx_t                            dec_ftq_idx,
    input logic                                com_valid,
    // FTQ pointers
    input ftq_ptr_t                            head_q,
    input ftq_ptr_t                            bp_q,
    input ftq_ptr_t                            if_q,
    input logic                                bp_valid,
    input ftq_idx_t                            bp_ftq_idx,
    input logic        [      CommitWidth-1:0] commit_valid,
    input ftq_idx_t    [      CommitWidth-1:0] commit_ftq_idx,
    // I-cache side
    input logic                                ic_req_valid,
    input logic                                ic_req_ready,
    input logic                                ic_kill,
    input logic                                ic_resp_valid,
    input logic                                mop_req,
    input logic        [    $clog2(BqDepth):0] inflight_q,
    input logic        [    $clog2(BqDepth):0] bq_count_q,
    input logic        [  $clog2(BqDepth)-1:0] drop_rd_q,
    input logic        [  $clog2(BqDepth)-1:0] drop_wr_q,
    input logic                                bq_pop,
    input logic                                bq_valid,
    input logic        [$clog2(IbufEntries):0] ibuf_cnt_q
);

  logic [FtqIdxWidth:0] live_count;
  assign live_count = bp_q - head_q;

  function automatic logic is_live(ftq_ptr_t head, logic [FtqIdxWidth:0] count, ftq_idx_t idx);
    return (FtqIdxWidth + 1)'(ftq_idx_t'(idx - head.idx)) < count;
  endfunction

  // Decode handshake
  FetchValidContiguous_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    ((fetch_valid & (fetch_valid + 1'b1)) == '0));

  for (genvar i = 0; i < FetchWidth; i++) begin : gen_hold
    FetchGroupHeld_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (fetch_valid[i] && !fetch_ready && !(redirect.valid && !redirect.keep_ibuf)) |=>
      (fetch_valid[i] && (fetch_slot[i] == $past(
        fetch_slot[i]
    ))));
  end

  // FTQ pointers: head <= fetch <= prediction, at most FtqEntries live.
  FtqCountInRange_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    live_count <= (FtqIdxWidth + 1)'(FtqEntries));
  FtqFetchBehindPrediction_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (if_q - head_q) <= live_count);

  // Entries named by other units must be live. A redirect that loses to a higher-priority one
  // in its cycle is not checked, nor is a commit redirect: with an empty ROB it may carry a
  // stale index, and the FTQ then restarts after its head.
  FtqBranchRedirectLive_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (br_valid && !com_valid) |-> is_live(
      head_q, live_count, br_ftq_idx
  ));
  FtqDecodeRedirectLive_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (dec_valid && !br_valid && !com_valid) |-> is_live(
      head_q, live_count, dec_ftq_idx
  ));
  FtqUpdateLive_A :
  assert property (@(posedge clk_i) disable iff (rst_i) bp_valid |-> is_live(
      head_q, live_count, bp_ftq_idx
  ));
  for (genvar i = 0; i < CommitWidth; i++) begin : gen_commit
    FtqCommitLive_A :
    assert property (@(posedge clk_i) disable iff (rst_i) commit_valid[i] |-> is_live(
        head_q, live_count, commit_ftq_idx[i]
    ));
  end

  // I-cache: kill with every redirect; requests only within the block queue credits.
  IcacheCredits_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (inflight_q + bq_count_q) <= ($clog2(
      BqDepth
  ) + 1)'(BqDepth));
  // A commit redirect changes privilege and satp: its first request waits a cycle.
  CommitRedirectNoRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) com_valid |-> !ic_req_valid);
  IcacheResponseExpected_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (ic_resp_valid && !ic_kill) |-> (inflight_q != '0));
  // One drop mark per request in flight: the mark ring holds exactly the requests counted.
  DropMarksInFlight_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $clog2(
      BqDepth
  )'(drop_wr_q - drop_rd_q) == $clog2(
      BqDepth
  )'(inflight_q));
  // The MOP lookup of a block is made from the F1 flop, the cycle after its I-cache request.
  MopLookupAfterRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (ic_req_valid && ic_req_ready) |=> mop_req);
  MopLookupOnlyAfterRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (!(ic_req_valid && ic_req_ready)) |=> !mop_req);
  BlockQueuePopValid_A :
  assert property (@(posedge clk_i) disable iff (rst_i) bq_pop |-> bq_valid);
  FetchBufferInRange_A :
  assert property (@(posedge clk_i) disable iff (rst_i) ibuf_cnt_q <= ($clog2(
      IbufEntries
  ) + 1)'(IbufEntries));

  logic unused_chk;
  assign unused_chk = ic_req_ready;

endmodule
