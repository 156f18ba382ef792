// Checker for wh_lsu, bound by module type (wh_lsu_bind.sv).
// A load tag broadcast is followed in the next cycle by the register write of that tag on
// the same pipe, unless a kill arrives; a register write comes with a completion (one cycle
// later, unless a kill arrives, while a load data trigger is enabled: cpl_late); the store
// port request holds until accepted unless flush_all withdraws a head operation; the queue
// occupancies stay within their sizes and rename never allocates more than is free; a load
// reaches its first address stage only after its store-set prediction was recorded (one
// cycle after allocation); a refetch report on the store completion port carries no
// exception; a store completes without an exception only with its data in the store queue;
// a load that shows a forwarding store to the ordering check lies less than one ROB size
// after that store (both were in the ROB together), so the check's age compare of that store
// with a later one is exact. Branch masks: kill_mask is empty without br_kill and shares no
// bit with resolve_mask; an operation performed at the ROB head (load queue head, store
// queue commit pointer) holds no branch bit, nor does a committed store; the ROB identifier
// registered for the head compare is that of the entry it stands for. Each queue's occupancy,
// kept by counting, equals its valid entries, and its tail lies that many entries after its
// head. A data-cache load request whose load is killed in its cycle is cancelled (kill) in
// the next one, and only such a request.
module wh_lsu_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_i,
    input wakeup_t   [            1:0] wakeup,
    input logic      [            1:0] wb_valid,
    input preg_t     [            1:0] wb_preg,
    input logic      [            1:0] cpl_valid,
    input logic      [            1:0] cpl_late,
    input logic                        br_kill,
    input logic                        flush_all,
    input logic                        st_req_valid,
    input logic                        st_req_ready,
    input paddr_t                      st_req_paddr,
    input logic      [   LqIdxWidth:0] lq_count,
    input logic      [   SqIdxWidth:0] sq_count,
    input logic      [DecodeWidth-1:0] alloc_load,
    input logic      [DecodeWidth-1:0] alloc_store,
    input logic      [   LqIdxWidth:0] lq_free,
    input logic      [   SqIdxWidth:0] sq_free,
    input logic      [            1:0] x_lq_we,
    // Data-cache load ports: request in T, cancel in T+1 of a request killed in T
    input logic      [            1:0] dc_req,
    input logic      [            1:0] dc_req_killed,   // the request's load is killed in T
    input logic      [            1:0] dc_kill,
    input lsu_kind_e [            1:0] x_kind,
    input logic      [            1:0] x_dep_ready,
    input complete_t                   st_cpl,
    // Store completions sent on port 2 (own or owed) and the store queue's data flags
    input logic                        st_send,
    input logic                        st_send_exc,
    input sq_idx_t                     st_send_idx,
    input logic      [  SqEntries-1:0] sq_data_valid,
    // Load-queue view of the ordering check
    input logic      [  LqEntries-1:0] lq_data,
    input logic      [  LqEntries-1:0] lq_fwd,
    input rob_id_t   [  LqEntries-1:0] lq_rob,
    input rob_id_t   [  LqEntries-1:0] lq_fwd_rob,
    // Branch masks and the head compare
    input br_mask_t                    kill_mask,
    input br_mask_t                    resolve_mask,
    input logic                        lq_hd_valid,
    input br_mask_t                    lq_hd_mask,
    input logic                        lq_hd_free,      // the load queue is empty
    input rob_id_t                     lq_hd_rob_reg,
    input rob_id_t                     lq_hd_rob,
    input logic                        sq_hd_valid,
    input br_mask_t                    sq_hd_mask,
    input logic                        sq_cmt_valid,    // an entry stands at the commit pointer
    input rob_id_t                     sq_cmt_rob_reg,
    input rob_id_t                     sq_cmt_rob,
    input logic      [  SqEntries-1:0] sq_valid,
    input logic      [  SqEntries-1:0] sq_committed,
    input br_mask_t  [  SqEntries-1:0] sq_mask,
    // Occupancy
    input logic      [  LqEntries-1:0] lq_valid,
    input lq_idx_t                     lq_head,
    input lq_idx_t                     lq_tail,
    input sq_idx_t                     sq_head,
    input sq_idx_t                     sq_tail
);

  // Distance in ROB identifiers from `older` to `younger`, over the identifier space of two
  // ROB sizes (the wrap bit above the index).
  function automatic int unsigned rob_dist(rob_id_t younger, rob_id_t older);
    int unsigned y;
    int unsigned o;
    y = (int'(younger.wrap) * RobEntries) + int'(younger.idx);
    o = (int'(older.wrap) * RobEntries) + int'(older.idx);
    return (y >= o) ? (y - o) : (y + (2 * RobEntries) - o);
  endfunction

  // A forwarding store that the ordering check compares by age was in the ROB with its load.
  logic [LqEntries-1:0] fwd_in_window;
  always_comb begin
    for (int i = 0; i < LqEntries; i++) begin
      fwd_in_window[i] = rob_dist(lq_rob[i], lq_fwd_rob[i]) < RobEntries;
    end
  end

  for (genvar i = 0; i < LqEntries; i++) begin : gen_fwd_window
    LsuFwdStoreInRobWindow_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (lq_data[i] && lq_fwd[i]) |-> fwd_in_window[i]);
  end

  for (genvar p = 0; p < 2; p++) begin : gen_pred
    LsuPredictionBeforeSearch_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (x_lq_we[p] && (x_kind[p] == LK_LOAD)) |-> x_dep_ready[p]);
  end

  // The cache request does not wait for the kill: a request whose load is killed in its
  // cycle is cancelled in the next one, and a cancel names only such a request.
  for (genvar p = 0; p < 2; p++) begin : gen_dc_cancel
    LsuDcKilledRequestCancelled_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (dc_req[p] && dc_req_killed[p]) |=> dc_kill[p]);
    LsuDcCancelOfKilledRequest_A :
    assert property (@(posedge clk_i) disable iff (rst_i) dc_kill[p] |-> $past(
        dc_req[p] && dc_req_killed[p]
    ));
  end

  // A store completes without an exception only once its data is in the store queue.
  LsuStoreCompletesWithData_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (st_send && !st_send_exc) |-> sq_data_valid[st_send_idx]);

  LsuLqCountValid_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (int'(lq_count) == $countones(
      lq_valid
  )) && (int'(lq_tail) == ((int'(lq_head) + int'(lq_count)) % LqEntries)));
  LsuSqCountValid_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (int'(sq_count) == $countones(
      sq_valid
  )) && (int'(sq_tail) == ((int'(sq_head) + int'(sq_count)) % SqEntries)));
  LsuKillMaskWithKill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !br_kill |-> (kill_mask == '0));
  LsuKillResolveDisjoint_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (kill_mask & resolve_mask) == '0);
  LsuLqHeadNoMask_A :
  assert property (@(posedge clk_i) disable iff (rst_i) lq_hd_valid |-> (lq_hd_mask == '0));
  LsuSqHeadNoMask_A :
  assert property (@(posedge clk_i) disable iff (rst_i) sq_hd_valid |-> (sq_hd_mask == '0));
  LsuLqHeadRob_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    !lq_hd_free |-> (lq_hd_rob_reg == lq_hd_rob));
  LsuSqCmtRob_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    sq_cmt_valid |-> (sq_cmt_rob_reg == sq_cmt_rob));
  for (genvar i = 0; i < SqEntries; i++) begin : gen_sq_cmt
    LsuCommittedNoMask_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (sq_valid[i] && sq_committed[i]) |-> (sq_mask[i] == '0));
  end

  LsuRefetchNoException_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (st_cpl.valid && st_cpl.refetch) |-> !st_cpl.exc_valid);

  for (genvar p = 0; p < 2; p++) begin : gen_pipe
    LsuWakeupThenWrite_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      wakeup[p].valid |=> ((wb_valid[p] && (wb_preg[p] == $past(
        wakeup[p].tag
    ))) || br_kill || flush_all));
    LsuWriteCompletes_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (wb_valid[p] && !cpl_late[p]) |-> cpl_valid[p]);
    LsuWriteCompletesLate_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (wb_valid[p] && cpl_late[p]) |=> (cpl_valid[p] || br_kill || flush_all));
  end

  LsuStoreReqHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (st_req_valid && !st_req_ready) |=> ((st_req_valid && $stable(
      st_req_paddr
  )) || flush_all));
  LsuLqCount_A :
  assert property (@(posedge clk_i) disable iff (rst_i) lq_count <= (LqIdxWidth + 1)'(LqEntries));
  LsuSqCount_A :
  assert property (@(posedge clk_i) disable iff (rst_i) sq_count <= (SqIdxWidth + 1)'(SqEntries));
  LsuAllocFits_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (($countones(
      alloc_load
  ) <= int'(lq_free)) && ($countones(
      alloc_store
  ) <= int'(sq_free))));

endmodule
