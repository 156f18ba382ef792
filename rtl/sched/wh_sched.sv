// Scheduler: unified issue queue (a macro-op pair is one entry), two-stage wakeup/select,
// age-based select over six issue ports (one pass per port over steered requests), payload
// read in the register-read stage, branch masks on every held operation.
// Latency: a tag broadcast in cycle X readies consumers for select in X+1. An entry selected in
// S is presented on issue_o in S+1 (register read); its tag is broadcast on wakeup_o[port] in
// S+1 (ALU, BRU, pairs) or wakeup_o[3] in S+3 (multiply); divides, CSR ops, loads and stores
// are broadcast by their units. A load's speculative tag (spec_wakeup_i, S+2) readies
// consumers other than stores for select in S+3; its cancel in S+4 squashes those selected in
// S+3 and S+4 and returns them to waiting; selects in a load shadow hold their entries until it
// has passed. A plain store issues its address and data parts apart on MEM0 (issue_o.st_addr,
// st_data name them).
// Handshakes: dispatch_i.ready is high when DecodeWidth entries are free; rename writes only
// then. issue_o has no backpressure: issue_o.port_block[p] stops select on port p that cycle.
// A pair on ALU0, ALU1 or BRU blocks that port in S+1, a store-tail pair MEM0 in S+2; a
// divide blocks divides in S+1, issue_o.div_busy from S+2. A CSR op selects only at the ROB
// head (commit_i.head_id), not two cycles after a multiply. An entry dispatched with tail_pending
// is not selectable in the next cycle, when dispatch_i.attach_valid may make it a pair.
// kill_mask removes every operation whose branch mask shares a bit with it; flush_all removes
// everything; resolve_mask clears bits in every held mask.
module wh_sched
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_sched_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_i,
          wh_dispatch_if.sched   dispatch_i,     // entries from rename
          wh_issue_if.sched      issue_o,        // register-read stage, per port
          wh_wakeup_if.source    wakeup_o,       // N=4: ALU0, ALU1, BRU, MDU (multiply)
          wh_wakeup_if.sink      exec_wakeup_i,  // N=1: divider and CSR results
          wh_wakeup_if.sink      lsu_wakeup_i,   // N=2: load pipes
          wh_spec_wakeup_if.sink spec_wakeup_i,  // N=2: speculative load tags and cancels
          wh_commit_if.sink      commit_i,       // ROB head: CSR ops issue there only
          wh_flush_if.sink       flush_i,        // kill and resolve masks, flush_all
          wh_perf_if.source      perf_o          // EV_ISSUED, EV_IQ_FULL, EV_SCHED_REPLAY,
                                                 // EV_MISP_RECOVERY
);

  if (wakeup_o.N != SchedWakeups) begin : gen_wakeup_o_check
    $error("wh_sched: wakeup_o must have %0d buses", SchedWakeups);
  end
  if (exec_wakeup_i.N != ExecWakeups) begin : gen_exec_check
    $error("wh_sched: exec_wakeup_i must have %0d buses", ExecWakeups);
  end
  if (lsu_wakeup_i.N != LsuWakeups) begin : gen_lsu_check
    $error("wh_sched: lsu_wakeup_i must have %0d buses", LsuWakeups);
  end
  if (spec_wakeup_i.N != LsuWakeups) begin : gen_spec_check
    $error("wh_sched: spec_wakeup_i must have %0d buses", LsuWakeups);
  end
  if (SchedWakeups + ExecWakeups + LsuWakeups != NumWakeupBuses) begin : gen_bus_count_check
    $error("wh_sched: the wakeup buses must add up to wh_pkg::NumWakeupBuses");
  end
  if (IssuePorts != 6 || MulLatency != 3) begin : gen_port_check
    $error("wh_sched: built for six issue ports and a multiply latency of three");
  end

  // Entry state
  iq_vec_t valid;
  logic [IqEntries-1:0][DecodeWidth-1:0] write_slot;
  iq_mat_t older;
  iq_vec_t req_alu;
  iq_vec_t req_bru;
  iq_vec_t req_mdu;
  iq_vec_t req_mdu_free;  // MDU requests without the divides held back
  logic div_blocked;
  iq_vec_t req_ld;
  iq_vec_t req_st;
  iq_vec_t st_pair;
  iq_vec_t st_addr;
  iq_vec_t st_data;
  iq_vec_t is_pair;
  iq_vec_t is_div;
  iq_vec_t is_csr;
  iq_vec_t steer_p0;
  iq_vec_t steer_p1;
  iq_vec_t steer_bru;
  br_mask_t [IqEntries-1:0] br_mask;
  br_mask_t [IqEntries-1:0] tail_mask;
  logic [IqEntries-1:0][DecodeWidth-1:0] attach_slot;
  iq_vec_t csr_at_head;  // a CSR op that is the ROB head
  logic csr_blocked;
  logic [1:0] mul_sel_q;  // [d]: a multiply selected on MDU d+1 cycles ago
  logic csr_wait_q;  // a CSR op at the head requested and was held back in the last cycle
  preg_t [IqEntries-1:0] dst_tag;
  bcast_e [IqEntries-1:0] bcast;
  rob_id_t [IqEntries-1:0] rob_id;
  iq_vec_t bcast_l1;
  iq_vec_t bcast_l3;
  // Allocation
  iq_vec_t [DecodeWidth-1:0] alloc;
  logic disp_ready;
  // Select stage
  logic [IssuePorts-1:0] block;
  iq_vec_t [IssuePorts-1:0] grant;
  logic [IssuePorts-1:0] grant_valid;
  iq_vec_t grant_any;
  wakeup_t [WakeupBuses-1:0] wakeup_all;
  // Register-read stage (select registers)
  logic [IssuePorts-1:0] rr_valid_q;
  iq_vec_t [IssuePorts-1:0] rr_sel_q;
  rob_id_t [IssuePorts-1:0] rr_rob_id_q;
  br_mask_t [IssuePorts-1:0] rr_mask_q;  // head's branch mask, current
  br_mask_t [PairPorts-1:0] rr_tail_mask_q;
  logic [PairPorts-1:0] rr_pair_q;
  logic [PairPorts-1:0] pair_grant;  // a pair granted on the port this cycle
  logic rr_st_addr_q;  // MEM0 in register read: store parts carried
  logic rr_st_data_q;
  logic [IssuePorts-1:0] rr_killed;
  logic [IssuePorts-1:0] rr_squash;  // withdrawn by a load cancel
  // Load shadows
  iq_vec_t [LsuWakeups-1:0] shadow_dep;
  iq_vec_t squash;
  iq_vec_t squash_q;
  // Broadcast registers: latency 1 on ALU0, ALU1, BRU; multiply delay line on MDU
  logic [PortBru:PortAlu0] bc_valid_q;
  preg_t [PortBru:PortAlu0] bc_tag_q;
  logic [MulLatency-1:0] mul_valid_q;  // [d]: multiply selected d+1 cycles ago
  preg_t [MulLatency-1:0] mul_tag_q;
  br_mask_t mul2_mask_q;
  logic mul2_killed;
  // Occupancy blocks
  logic st_pair1_q;
  logic st_pair2_q;
  logic div_block_q;
  exec_uop_t [IssuePorts-1:0] rd_head;
  exec_uop_t [PairPorts-1:0] rd_tail;
  // Mispredict recovery measurement
  logic recov_q;
  rob_id_t recov_rob_id_q;
  logic recov_active;
  logic recov_end;

  // A held operation dies by its branch mask (one AND and an OR) or by flush_all.
  function automatic logic killed(br_mask_t mask, br_mask_t kill_mask, logic flush_all);
    return flush_all | br_mask_killed(mask, kill_mask);
  endfunction

  function automatic br_mask_t sel_mask(iq_vec_t sel, br_mask_t [IqEntries-1:0] masks);
    br_mask_t acc;
    acc = '0;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      if (sel[i]) acc = acc | masks[i];
    end
    return acc;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Wakeup buses compared this cycle: the scheduler's own, then execute's, then the LSU's.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < SchedWakeups; b++) begin
      wakeup_all[b] = wakeup_o.bus[b];
    end
    for (int unsigned b = 0; b < ExecWakeups; b++) begin
      wakeup_all[SchedWakeups+b] = exec_wakeup_i.bus[b];
    end
    for (int unsigned b = 0; b < LsuWakeups; b++) begin
      wakeup_all[SchedWakeups+ExecWakeups+b] = lsu_wakeup_i.bus[b];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entries, allocation, select, payload
  // ---------------------------------------------------------------------------------------
  wh_sched_alloc i_alloc (
      .valid_i(valid),
      .alloc_o(alloc),
      .ready_o(disp_ready)
  );

  assign dispatch_i.ready = disp_ready;

  wh_sched_iq i_iq (
      .clk_i             (clk_i),
      .rst_i             (rst_i),
      .disp_valid_i      (dispatch_i.valid),
      .disp_entry_i      (dispatch_i.entry),
      .disp_ready_i      (disp_ready),
      .alloc_i           (alloc),
      .wakeup_i          (wakeup_all),
      .spec_wakeup_i     (spec_wakeup_i.bus),
      .spec_cancel_i     (spec_wakeup_i.cancel),
      .attach_valid_i    (dispatch_i.attach_valid),
      .attach_tail_i     (dispatch_i.attach_tail),
      .attach_src_valid_i(dispatch_i.attach_src_valid),
      .attach_src_tag_i  (dispatch_i.attach_src_tag),
      .attach_src_ready_i(dispatch_i.attach_src_ready),
      .br_kill_i         (flush_i.br_kill),
      .kill_mask_i       (flush_i.kill_mask),
      .resolve_mask_i    (flush_i.resolve_mask),
      .flush_all_i       (flush_i.flush_all),
      .grant_i           (grant_any),
      .bus_pair_i        (rr_pair_q),
      .pair_grant_i      (pair_grant),
      .bru_single_i      (~block[PortBru] & ~|req_bru),
      .valid_o           (valid),
      .write_slot_o      (write_slot),
      .attach_slot_o     (attach_slot),
      .older_o           (older),
      .req_alu_o         (req_alu),
      .req_bru_o         (req_bru),
      .req_mdu_o         (req_mdu),
      .req_ld_o          (req_ld),
      .req_st_o          (req_st),
      .st_pair_o         (st_pair),
      .st_addr_o         (st_addr),
      .st_data_o         (st_data),
      .is_pair_o         (is_pair),
      .is_div_o          (is_div),
      .is_csr_o          (is_csr),
      .steer_p0_o        (steer_p0),
      .steer_p1_o        (steer_p1),
      .steer_bru_o       (steer_bru),
      .br_mask_o         (br_mask),
      .tail_mask_o       (tail_mask),
      .dst_tag_o         (dst_tag),
      .bcast_o           (bcast),
      .rob_id_o          (rob_id),
      .shadow_dep_o      (shadow_dep),
      .squash_o          (squash)
  );

  // Port blocks of this cycle: the units' requests, occupancy of ALU0, ALU1 or BRU by a pair
  // selected there in the previous cycle and agu slot 0 taken by a store-tail pair selected
  // two cycles ago.
  always_comb begin
    block = issue_o.port_block;
    for (int unsigned k = 0; k < PairPorts; k++) begin
      block[k] = block[k] | (rr_valid_q[k] & rr_pair_q[k]);
    end
    block[PortMem0] = block[PortMem0] | st_pair2_q;
  end

  // Divides wait for the divider: the cycle after a divide's select (div_block_q), then while
  // execute reports it occupied. Both come from registers; other MDU operations still select.
  assign div_blocked = div_block_q | issue_o.div_busy;

  // CSR ops execute non-speculatively at the ROB head, after every older instruction has
  // retired (the CSR file reads the state they left and holds one pending write). A multiply
  // selected two cycles earlier would enter the MDU's write-back register in the CSR op's
  // write-back cycle. The compare reads registers only (rob_id, head_id).
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      csr_at_head[i] = commit_i.head_valid & (rob_id[i] == commit_i.head_id);
    end
  end

  // While a CSR op at the head is held back, younger multiplies could take the port every
  // cycle; from the cycle after, no other MDU operation selects, so the CSR op selects at most
  // three cycles after it first requested.
  assign csr_blocked = mul_sel_q[1];
  assign req_mdu_free = req_mdu & ~(is_div & {IqEntries{div_blocked}}) &
      ~(is_csr & ~(csr_at_head & {IqEntries{~csr_blocked}})) & (is_csr | {IqEntries{~csr_wait_q}});

  wh_sched_select i_select (
      .req_alu_i  (req_alu),
      .is_pair_i  (is_pair),
      .req_bru_i  (req_bru),
      .req_mdu_i  (req_mdu_free),
      .req_ld_i   (req_ld),
      .req_st_i   (req_st),
      .steer_p0_i (steer_p0),
      .steer_p1_i (steer_p1),
      .steer_bru_i(steer_bru),
      .older_i    (older),
      .block_i    (block),
      .grant_o    (grant)
  );

  always_comb begin
    for (int unsigned k = 0; k < PairPorts; k++) begin
      pair_grant[k] = |(grant[k] & is_pair);
    end
  end

  always_comb begin
    grant_any = '0;
    for (int unsigned p = 0; p < IssuePorts; p++) begin
      grant_valid[p] = |grant[p];
      grant_any      = grant_any | grant[p];
    end
  end

  wh_sched_payload i_payload (
      .clk_i        (clk_i),
      .disp_entry_i (dispatch_i.entry),
      .write_slot_i (write_slot),
      .attach_tail_i(dispatch_i.attach_tail),
      .attach_slot_i(attach_slot),
      .rd_sel_i     (rr_sel_q),
      .head_o       (rd_head),
      .tail_o       (rd_tail)
  );

  // ---------------------------------------------------------------------------------------
  // Select registers: grant, the granted entry's ROB identifier, pair flag and broadcast tag.
  // One-hot AND-OR reads of the entry fields.
  // ---------------------------------------------------------------------------------------
  function automatic preg_t sel_tag(iq_vec_t sel, preg_t [IqEntries-1:0] tags);
    preg_t acc;
    acc = '0;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      if (sel[i]) acc = acc | tags[i];
    end
    return acc;
  endfunction

  function automatic rob_id_t sel_rob_id(iq_vec_t sel, rob_id_t [IqEntries-1:0] ids);
    rob_id_t acc;
    acc = '0;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      if (sel[i]) acc = acc | ids[i];
    end
    return acc;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      bcast_l1[i] = (bcast[i] == BC_L1);
      bcast_l3[i] = (bcast[i] == BC_L3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rr_valid_q <= '0;
      rr_pair_q  <= '0;
    end else begin
      rr_valid_q <= grant_valid;
      rr_pair_q  <= pair_grant;
    end
  end

  for (genvar p = 0; p < IssuePorts; p++) begin : gen_rr
    always_ff @(posedge clk_i) begin
      if (grant_valid[p]) begin
        rr_sel_q[p]    <= grant[p];
        rr_rob_id_q[p] <= sel_rob_id(grant[p], rob_id);
        rr_mask_q[p]   <= br_mask_resolve(sel_mask(grant[p], br_mask), flush_i.resolve_mask);
      end
    end
  end

  for (genvar k = 0; k < PairPorts; k++) begin : gen_rr_tail
    always_ff @(posedge clk_i) begin
      if (grant_valid[k]) begin
        rr_tail_mask_q[k] <= br_mask_resolve(sel_mask(grant[k], tail_mask), flush_i.resolve_mask);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid[PortMem0]) begin
      rr_st_addr_q <= |(grant[PortMem0] & st_addr);
      rr_st_data_q <= |(grant[PortMem0] & st_data);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Load-shadow squash of the register-read operation: selected in the previous cycle, its
  // entry is withdrawn by this cycle's cancel (selected in S+3 of the load) or was withdrawn
  // in the select cycle itself (selected in S+4, squash_q). The AND-OR over the entries reads
  // registers only; the cancels enter at the last gate.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      squash_q <= '0;
    end else begin
      squash_q <= squash;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < IssuePorts; p++) begin
      rr_squash[p] = |(rr_sel_q[p] & squash_q);
      for (int unsigned n = 0; n < LsuWakeups; n++) begin
        rr_squash[p] = rr_squash[p] | (spec_wakeup_i.cancel[n] & (|(rr_sel_q[p] & shadow_dep[n])));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register-read stage outputs. An operation whose head is killed this cycle, or that a load
  // cancel squashes, is not issued.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned p = 0; p < IssuePorts; p++) begin
      rr_killed[p] = killed(rr_mask_q[p], flush_i.kill_mask, flush_i.flush_all);
      issue_o.valid[p] = rr_valid_q[p] & ~rr_killed[p] & ~rr_squash[p];
    end
    for (int unsigned k = 0; k < PairPorts; k++) begin
      issue_o.is_pair[k] = rr_valid_q[k] & rr_pair_q[k];
    end
  end

  // The payload's masks were written at dispatch; the operations leave with their current
  // masks (no bit resolved in this cycle or before).
  always_comb begin
    for (int unsigned p = 0; p < IssuePorts; p++) begin
      issue_o.uop[p]         = rd_head[p];
      issue_o.uop[p].br_mask = br_mask_resolve(rr_mask_q[p], flush_i.resolve_mask);
    end
    for (int unsigned k = 0; k < PairPorts; k++) begin
      issue_o.tail[k]         = rd_tail[k];
      issue_o.tail[k].br_mask = br_mask_resolve(rr_tail_mask_q[k], flush_i.resolve_mask);
    end
  end

  assign issue_o.st_addr = rr_st_addr_q;
  assign issue_o.st_data = rr_st_data_q;

  // ---------------------------------------------------------------------------------------
  // Broadcasts. Latency 1: the tag registered at select is on the bus in S+1. Multiply: the
  // delay line drops an op killed in S+1 or S+2 and puts the tag on the bus in S+3. An
  // operation squashed in register read broadcasts nothing, so its dependents never wake.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      bc_valid_q  <= '0;
      mul_valid_q <= '0;
    end else begin
      for (int unsigned p = PortAlu0; p <= PortBru; p++) begin
        bc_valid_q[p] <= |(grant[p] & bcast_l1);
      end
      mul_valid_q[0] <= |(grant[PortMdu] & bcast_l3);
      mul_valid_q[1] <= mul_valid_q[0] & ~rr_killed[PortMdu] & ~rr_squash[PortMdu];
      mul_valid_q[2] <= mul_valid_q[1] & ~mul2_killed;
    end
  end

  assign mul2_killed = killed(mul2_mask_q, flush_i.kill_mask, flush_i.flush_all);

  always_ff @(posedge clk_i) begin
    for (int unsigned p = PortAlu0; p <= PortBru; p++) begin
      if (grant_valid[p]) begin
        bc_tag_q[p] <= sel_tag(grant[p], dst_tag);
      end
    end
    if (grant_valid[PortMdu]) begin
      mul_tag_q[0] <= sel_tag(grant[PortMdu], dst_tag);
    end
    if (mul_valid_q[0]) begin
      mul_tag_q[1] <= mul_tag_q[0];
      mul2_mask_q  <= br_mask_resolve(rr_mask_q[PortMdu], flush_i.resolve_mask);
    end
    if (mul_valid_q[1]) begin
      mul_tag_q[2] <= mul_tag_q[1];
    end
  end

  always_comb begin
    for (int unsigned p = PortAlu0; p <= PortBru; p++) begin
      wakeup_o.bus[p].valid = bc_valid_q[p] & ~rr_squash[p];
      wakeup_o.bus[p].tag   = bc_tag_q[p];
    end
    wakeup_o.bus[PortMdu].valid = mul_valid_q[MulLatency-1];
    wakeup_o.bus[PortMdu].tag   = mul_tag_q[MulLatency-1];
  end

  // ---------------------------------------------------------------------------------------
  // Occupancy blocks registered at select.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      st_pair1_q  <= 1'b0;
      st_pair2_q  <= 1'b0;
      div_block_q <= 1'b0;
      mul_sel_q   <= '0;
      csr_wait_q  <= 1'b0;
    end else begin
      st_pair1_q   <= |((grant[PortAlu0] | grant[PortAlu1]) & st_pair);
      st_pair2_q   <= st_pair1_q;
      div_block_q  <= |(grant[PortMdu] & is_div);
      mul_sel_q[0] <= |(grant[PortMdu] & ~is_div & ~is_csr);
      mul_sel_q[1] <= mul_sel_q[0];
      csr_wait_q   <= |(req_mdu & is_csr & csr_at_head) & csr_blocked;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Mispredict recovery: from the br_kill cycle (the cycle after the branch resolved) up to
  // the select of the first operation younger than the branch, seen in its register-read
  // cycle, which is not counted: the count is select cycle - resolution cycle. A later
  // br_kill (an older branch) takes over the interval; flush_all ends it. Off the select loop:
  // registers and the issued flags only.
  // ---------------------------------------------------------------------------------------
  assign recov_active = flush_i.br_kill | recov_q;

  always_comb begin
    recov_end = 1'b0;
    for (int unsigned p = 0; p < IssuePorts; p++) begin
      recov_end = recov_end | (issue_o.valid[p] & rob_younger(rr_rob_id_q[p], recov_rob_id_q));
    end
    recov_end = recov_end & recov_q & ~flush_i.br_kill;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      recov_q <= 1'b0;
    end else begin
      recov_q <= recov_active & ~recov_end & ~flush_i.flush_all;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_i.br_kill) begin
      recov_rob_id_q <= flush_i.br_rob_id;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc = '0;
    perf_o.inc[EV_ISSUED] = 3'($countones(rr_valid_q));
    perf_o.inc[EV_IQ_FULL] = {2'b00, ~disp_ready};
    perf_o.inc[EV_SCHED_REPLAY] = 3'($countones(rr_valid_q & rr_squash));
    perf_o.inc[EV_MISP_RECOVERY] = {2'b00, recov_active & ~recov_end & ~flush_i.flush_all};
  end

endmodule
