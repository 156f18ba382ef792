// Scheduler checker, bound to wh_sched: one-hot grants per port, no entry granted twice, no
// grant of an entry that is not valid and ready for that port, no select on a blocked port,
// allocation of distinct free entries only when ready, no single ALU operation on BRU while a
// branch requests, no kill that splits a pair, and a MEM0 grant that issues at least one part
// of a store.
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
    input logic                           br_kill_i,
    input rob_id_t                        br_rob_id_i,
    input iq_vec_t                        is_pair_i,
    input rob_id_t      [  IqEntries-1:0] head_rob_id_i,
    input exec_uop_t                      tail_i       [IqEntries]
);

  iq_vec_t [IssuePorts-1:0] port_req;
  iq_vec_t                  split_pair;

  assign port_req[PortAlu0] = req_alu_i;
  assign port_req[PortAlu1] = req_alu_i;
  assign port_req[PortBru]  = req_bru_i | (req_alu_i & ~is_pair_i);
  assign port_req[PortMdu]  = req_mdu_i;
  assign port_req[PortMem0] = req_ld_i | req_st_i;
  assign port_req[PortMem1] = req_ld_i;

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      split_pair[i] = valid_i[i] & is_pair_i[i] & br_kill_i & ~rob_younger(
          head_rob_id_i[i], br_rob_id_i) & rob_younger(tail_i[i].rob_id, br_rob_id_i);
    end
  end

  for (genvar p = 0; p < IssuePorts; p++) begin : gen_port
    GrantOneHot_A :
    assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(grant_i[p]));
    GrantRequested_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
      (grant_i[p] & ~(port_req[p] & valid_i)) == '0);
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

  NoSplitPair_A :
  assert property (@(posedge clk_i) disable iff (rst_i) split_pair == '0);

endmodule
