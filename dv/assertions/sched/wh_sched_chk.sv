// Scheduler checker, bound to wh_sched: one-hot grants per port, no entry granted twice, no
// grant of an entry that is not valid and ready for that port or not steered to it, no select
// on a blocked port, allocation of distinct free entries only when ready, no ALU-class
// operation on BRU while a branch requests, no pair with a store tail on BRU, no kill that
// splits a pair, no grant of a head waiting for its tail, a pending head that is a single ALU
// operation, and a MEM0 grant that issues at least one part of a store.
// Latency: all properties are checked in the cycle of the select or dispatch they describe.
// Handshakes: inputs only.
module wh_sched_chk
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_sched_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_i,
    // Select stage
    input iq_vec_t      [ IssuePorts-1:0] grant_i,
    input logic         [ IssuePorts-1:0] block_i,
    input iq_vec_t                        valid_i,
    input iq_vec_t                        req_alu_i,
    input iq_vec_t                        req_bru_i,
    input iq_vec_t                        req_mdu_i,
    input iq_vec_t                        is_div_i,
    input logic                           div_blocked_i,
    input iq_vec_t                        req_ld_i,
    input iq_vec_t                        req_st_i,
    input iq_vec_t                        st_addr_i,
    input iq_vec_t                        st_data_i,
    // Allocation and dispatch
    input iq_vec_t      [DecodeWidth-1:0] alloc_i,
    input logic                           disp_ready_i,
    input logic         [DecodeWidth-1:0] disp_valid_i,
    input iq_dispatch_t [DecodeWidth-1:0] disp_entry_i,
    // Kills and the pairs held
    input br_mask_t                       kill_mask_i,
    input iq_vec_t                        is_pair_i,
    input iq_vec_t                        st_pair_i,
    input br_mask_t     [  IqEntries-1:0] br_mask_i,
    input br_mask_t     [  IqEntries-1:0] tail_mask_i,
    // Steering and heads waiting for their tails
    input iq_vec_t                        steer_p0_i,
    input iq_vec_t                        steer_p1_i,
    input iq_vec_t                        steer_bru_i,
    input iq_vec_t                        pend_i
);

  iq_vec_t [IssuePorts-1:0] port_req;
  iq_vec_t                  split_pair;
  iq_vec_t [IssuePorts-1:0] port_steer;

  // Entries each port may take: its own steering, and a blocked partner's.
  assign port_steer[PortAlu0] = steer_p0_i | (steer_p1_i & {IqEntries{block_i[PortAlu1]}});
  assign port_steer[PortAlu1] = steer_p1_i | (steer_p0_i & {IqEntries{block_i[PortAlu0]}});
  assign port_steer[PortBru] = req_bru_i | steer_bru_i;
  assign port_steer[PortMdu] = '1;
  assign port_steer[PortMem0] = req_st_i | steer_p0_i |
      (steer_p1_i & {IqEntries{block_i[PortMem1]}});
  assign port_steer[PortMem1] = steer_p1_i | (steer_p0_i & {IqEntries{block_i[PortMem0]}});

  assign port_req[PortAlu0] = req_alu_i;
  assign port_req[PortAlu1] = req_alu_i;
  assign port_req[PortBru] = req_bru_i | (req_alu_i & ~st_pair_i);
  assign port_req[PortMdu] = req_mdu_i;
  assign port_req[PortMem0] = req_ld_i | req_st_i;
  assign port_req[PortMem1] = req_ld_i;

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      split_pair[i] = valid_i[i] & is_pair_i[i] & ~br_mask_killed(br_mask_i[i], kill_mask_i) &
          br_mask_killed(tail_mask_i[i], kill_mask_i);
    end
  end

  for (genvar p = 0; p < IssuePorts; p++) begin : gen_port
    GrantOneHot_A :
    assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(grant_i[p]));
    GrantRequested_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (grant_i[p] & ~(port_req[p] & valid_i)) == '0);
    GrantSteered_A :
    assert property (@(posedge clk_i) disable iff (rst_i) (grant_i[p] & ~port_steer[p]) == '0);
    GrantNotPending_A :
    assert property (@(posedge clk_i) disable iff (rst_i) (grant_i[p] & pend_i) == '0);
    GrantNotBlocked_A :
    assert property (@(posedge clk_i) disable iff (rst_i) block_i[p] |-> (grant_i[p] == '0));
    for (genvar q = p + 1; q < IssuePorts; q++) begin : gen_other
      GrantOncePerEntry_A :
      assert property (@(posedge clk_i) disable iff (rst_i) (grant_i[p] & grant_i[q]) == '0);
    end
  end

  ReadyMatchesFree_A :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_ready_i == ($countones(
      ~valid_i
  ) >= DecodeWidth));

  for (genvar w = 0; w < DecodeWidth; w++) begin : gen_slot
    AllocFreeOneHot_A :
    assert property (@(posedge clk_i) disable iff (rst_i) disp_ready_i |-> ($onehot(
        alloc_i[w]
    ) && ((alloc_i[w] & valid_i) == '0)));
    for (genvar v = w + 1; v < DecodeWidth; v++) begin : gen_other
      AllocDistinct_A :
      assert property (@(posedge clk_i) disable iff (rst_i)
        disp_ready_i |-> ((alloc_i[w] & alloc_i[v]) == '0));
    end
    PendingHeadIsAlu_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (disp_valid_i[w] && disp_ready_i && disp_entry_i[w].tail_pending) |->
        (!disp_entry_i[w].is_pair && disp_entry_i[w].head.fu == FU_ALU));
    NoSystemOp_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (disp_valid_i[w] && disp_ready_i && !disp_entry_i[w].is_pair) |->
        (disp_entry_i[w].head.fu != FU_SYS));
  end

  // A kill between a pair's head and its tail is not supported (see the unit document).
  DivWaitsForDivider_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    div_blocked_i |-> ((grant_i[PortMdu] & is_div_i) == '0));

  BruBranchFirst_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    ((req_bru_i & valid_i) != '0) && !block_i[PortBru] |-> ((grant_i[PortBru] & req_bru_i) != '0));

  StorePartIssued_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (grant_i[PortMem0] & ~(st_addr_i | st_data_i)) == '0);

  // Only ALU0 and ALU1 send a store tail to agu slot 0.
  NoStoreTailOnBru_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (grant_i[PortBru] & st_pair_i) == '0);

  NoSplitPair_A :
  assert property (@(posedge clk_i) disable iff (rst_i) split_pair == '0);

endmodule
