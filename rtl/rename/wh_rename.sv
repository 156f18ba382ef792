// Rename and dispatch in two stages. RN1 (wh_rename_lookup): map-table read of the decode
// group, its intra-group dependences and the compare of its sources with the destinations of
// the group in RN2. RN2 (this module with wh_rename_group): pair formation, free-list
// allocation, checkpoints and branch masks, dependence conversion, and the ROB, issue-queue
// and load/store-queue writes at the end of the cycle, all or nothing for the run it takes.
// Latency: a decode group is taken into RN2 at the end of its RN1 cycle and written out from
// RN2 one cycle later at the earliest. Handshake: decode_i.ready is high when RN2 is empty or
// takes its last slots in this cycle. Ordering (wh_rename_order): a run ends before a uop
// that drains before it, which is taken only into an empty ROB; after a uop that drains after
// it nothing is taken until the ROB is empty again; a load held by a FENCE ends the run.
// Recovery: br_kill restores checkpoint br_ckpt, flush_all the committed map, both at the end
// of the cycle; both stages are emptied and nothing is taken in either cycle.
module wh_rename
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_i,
          wh_decode_if.rename    decode_i,        // decode group
          wh_rob_alloc_if.rename rob_o,           // one ROB entry per instruction
          wh_dispatch_if.rename  iq_o,            // one issue-queue entry per op or pair
          wh_lsq_alloc_if.rename lsq_o,           // load and store queue allocation
          wh_commit_if.sink      commit_i,        // frees, committed map, checkpoint release
          wh_flush_if.sink       flush_i,         // branch kill and full flush
          wh_wakeup_if.sink      sched_wakeup_i,  // N=4: ALU0, ALU1, BRU, MUL
          wh_wakeup_if.sink      exec_wakeup_i,   // N=1: divider and CSR
          wh_wakeup_if.sink      lsu_wakeup_i,    // N=2: load pipes
          wh_perf_if.source      perf_o           // rename events
);

  localparam int unsigned NumWakeups = NumWakeupBuses;
  localparam int unsigned SlotWidth = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1;
  localparam int unsigned CntWidth = $clog2(DecodeWidth + 1);
  localparam int unsigned CommitCntW = $clog2(CommitWidth + 1);
  localparam int unsigned FlPtrWidth = $clog2(PhysRegs - 32) + 1;

  if (DecodeWidth < 1 || DecodeWidth > 8) begin : gen_width_check
    $error("wh_rename: DecodeWidth must be 1..8");
  end
  if ((1 << SqIdxWidth) < SqEntries || (1 << LqIdxWidth) < LqEntries) begin : gen_lsq_check
    $error("wh_rename: queue index widths too small");
  end

  // ROB identifier plus an offset below RobEntries, wrapping at RobEntries.
  function automatic rob_id_t rob_id_add(rob_id_t id, int unsigned off);
    rob_id_t r;
    int unsigned sum;
    sum = int'(id.idx) + off;
    r   = id;
    if (sum >= RobEntries) begin
      r.idx  = RobIdxWidth'(sum - RobEntries);
      r.wrap = !id.wrap;
    end else begin
      r.idx = RobIdxWidth'(sum);
    end
    return r;
  endfunction



  // Classification bits RN1 passes to RN2.
  localparam int unsigned ClsIq = 0;  // needs an issue-queue entry
  localparam int unsigned ClsRd = 1;  // allocates a register
  localparam int unsigned ClsLd = 2;  // load queue entry
  localparam int unsigned ClsSt = 3;  // store queue entry
  localparam int unsigned ClsCk = 4;  // takes a checkpoint
  localparam int unsigned ClsBits = 5;

  // ------------------------------------------------------------------------------------
  // RN2 group state: slots not yet taken (wh_rename_hold), serialisation wait
  // ------------------------------------------------------------------------------------
  logic                   serial_wait_q;
  logic                   serial_wait_d;

  logic [DecodeWidth-1:0] s_valid;
  uop_t [DecodeWidth-1:0] s_uop;
  logic [DecodeWidth-1:0] ser;  // drains before it: taken first in a run, into an empty ROB
  logic [DecodeWidth-1:0] ser_after;  // drains after it: taken alone
  logic [DecodeWidth-1:0] csr_serial;  // CSR write that restarts fetch after it retires
  logic [DecodeWidth-1:0] load_hold;  // load held behind a FENCE
  logic [DecodeWidth-1:0] cand;
  logic [DecodeWidth-1:0] take;
  logic                   fire;
  logic                   group_done;
  logic                   rn1_advance;
  logic                   rn2_load;
  logic [   CntWidth-1:0] n_take;

  // The run: a prefix of valid slots, ending before a uop that drains before it unless it is
  // first, after a uop that drains after it, and before a held load.
  always_comb begin
    logic run;
    logic after_seen;
    run        = 1'b1;
    after_seen = 1'b0;
    for (int j = 0; j < DecodeWidth; j++) begin
      run        = run && s_valid[j] && !load_hold[j] && !after_seen && ((j == 0) || !ser[j]);
      cand[j]    = run;
      after_seen = after_seen || ser_after[j];
    end
  end

  // ------------------------------------------------------------------------------------
  // State submodules
  // ------------------------------------------------------------------------------------
  logic kill;
  logic flush;
  assign flush = flush_i.flush_all;
  assign kill  = flush_i.br_kill && !flush_i.flush_all;

  rob_id_t [DecodeWidth-1:0] slot_rob_id;

  wh_rename_order i_order (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .valid_i       (s_valid),
      .uop_i         (s_uop),
      .rob_id_i      (slot_rob_id),
      .take_i        (take),
      .drain_before_o(ser),
      .drain_after_o (ser_after),
      .csr_serial_o  (csr_serial),
      .load_hold_o   (load_hold),
      .head_valid_i  (commit_i.head_valid),
      .head_id_i     (commit_i.head_id),
      .sq_free_i     (lsq_o.sq_free),
      .br_kill_i     (kill),
      .br_rob_id_i   (flush_i.br_rob_id),
      .flush_i       (flush)
  );

  preg_t   [           31:0] spec_map;
  logic    [   PhysRegs-1:0] preg_ready;
  preg_t   [   PhysRegs-1:0] wake_tag;
  preg_t   [DecodeWidth-1:0] free_preg;
  logic    [ FlPtrWidth-1:0] free_count;
  logic    [ FlPtrWidth-1:0] fl_head;
  logic    [ FlPtrWidth-1:0] restore_head;
  ckpt_t   [DecodeWidth-1:0] ckpt_free_idx;
  logic    [    CkptWidth:0] ckpt_free_count;
  wakeup_t [ NumWakeups-1:0] wakeups;

  assign wakeups = {lsu_wakeup_i.bus, exec_wakeup_i.bus, sched_wakeup_i.bus};

  // Commit-side updates
  logic [CommitWidth-1:0] commit_rd;
  logic [ CommitCntW-1:0] commit_alloc_count;

  always_comb begin
    commit_alloc_count = '0;
    for (int k = 0; k < CommitWidth; k++) begin
      commit_rd[k]       = commit_i.valid[k] && commit_i.rd_valid[k];
      commit_alloc_count = commit_alloc_count + CommitCntW'(commit_rd[k]);
    end
  end

  // ------------------------------------------------------------------------------------
  // Rename of the run
  // ------------------------------------------------------------------------------------
  logic  [DecodeWidth-1:0]                               need_iq;
  logic  [DecodeWidth-1:0]                               alloc_rd;
  logic  [DecodeWidth-1:0]                               is_load;
  logic  [DecodeWidth-1:0]                               is_store;
  logic  [DecodeWidth-1:0]                               need_ckpt;
  logic  [DecodeWidth-1:0][ CntWidth-1:0]                alloc_pos;
  preg_t [DecodeWidth-1:0]                               rd_preg;
  preg_t [DecodeWidth-1:0]                               old_preg;
  preg_t [DecodeWidth-1:0]                               own_tag;
  preg_t [DecodeWidth-1:0][          1:0]                rs_preg;
  logic  [DecodeWidth-1:0][          1:0]                src_valid;
  preg_t [DecodeWidth-1:0][          1:0]                src_tag;
  logic  [DecodeWidth-1:0][          1:0]                src_ready;
  logic  [DecodeWidth-1:0]                               pair_head;
  logic  [DecodeWidth-1:0][SlotWidth-1:0]                pair_tail_idx;
  logic  [DecodeWidth-1:0]                               pair_tail;
  logic  [DecodeWidth-1:0][          1:0]                from_head;
  logic  [DecodeWidth-1:0][IqSources-1:0]                pair_src_valid;
  preg_t [DecodeWidth-1:0][IqSources-1:0]                pair_src_tag;
  logic  [DecodeWidth-1:0][IqSources-1:0]                pair_src_ready;

  logic  [DecodeWidth-1:0][  ClsBits-1:0]                rn2_class;
  logic  [DecodeWidth-1:0][          1:0]                rn2_src_iq;
  logic  [DecodeWidth-1:0][          1:0]                rn2_src_grp;
  logic  [DecodeWidth-1:0][          1:0][SlotWidth-1:0] rn2_src_idx;
  preg_t [DecodeWidth-1:0][          1:0]                rn2_ext_preg;
  preg_t [DecodeWidth-1:0][          1:0]                rn2_ext_tag;
  logic  [DecodeWidth-1:0][          1:0]                rn2_ext_ready;
  logic  [DecodeWidth-1:0]                               rn2_old_grp;
  logic  [DecodeWidth-1:0][SlotWidth-1:0]                rn2_old_idx;
  preg_t [DecodeWidth-1:0]                               rn2_old_ext;

  // ------------------------------------------------------------------------------------
  // RN1: lookups of the decode group
  // ------------------------------------------------------------------------------------
  logic  [DecodeWidth-1:0][  ClsBits-1:0]                rn1_class;
  logic  [DecodeWidth-1:0][          1:0]                rn1_src_iq;
  logic  [DecodeWidth-1:0][          1:0]                rn1_src_grp;
  logic  [DecodeWidth-1:0][          1:0]                rn1_src_prev;
  logic  [DecodeWidth-1:0][          1:0][SlotWidth-1:0] rn1_src_idx;
  preg_t [DecodeWidth-1:0][          1:0]                rn1_src_preg;
  preg_t [DecodeWidth-1:0][          1:0]                rn1_src_tag;
  logic  [DecodeWidth-1:0][          1:0]                rn1_src_ready;
  logic  [DecodeWidth-1:0]                               rn1_old_grp;
  logic  [DecodeWidth-1:0]                               rn1_old_prev;
  logic  [DecodeWidth-1:0][SlotWidth-1:0]                rn1_old_idx;
  preg_t [DecodeWidth-1:0]                               rn1_old_preg;
  logic  [DecodeWidth-1:0]                               rn1_need_iq;
  logic  [DecodeWidth-1:0]                               rn1_alloc_rd;
  logic  [DecodeWidth-1:0]                               rn1_is_load;
  logic  [DecodeWidth-1:0]                               rn1_is_store;
  logic  [DecodeWidth-1:0]                               rn1_need_ckpt;
  areg_t [DecodeWidth-1:0]                               rn2_rd;

  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_rn1_class
    assign rn1_class[j][ClsIq] = rn1_need_iq[j];
    assign rn1_class[j][ClsRd] = rn1_alloc_rd[j];
    assign rn1_class[j][ClsLd] = rn1_is_load[j];
    assign rn1_class[j][ClsSt] = rn1_is_store[j];
    assign rn1_class[j][ClsCk] = rn1_need_ckpt[j];
    assign rn2_rd[j]           = s_uop[j].rd;
  end

  wh_rename_lookup i_lookup (
      .valid_i       (decode_i.valid),
      .uop_i         (decode_i.uop),
      .spec_map_i    (spec_map),
      .ready_i       (preg_ready),
      .wake_tag_i    (wake_tag),
      .wakeup_i      (wakeups),
      .commit_valid_i(commit_rd),
      .commit_preg_i (commit_i.rd_preg),
      .rn2_valid_i   (s_valid),
      .rn2_alloc_i   (alloc_rd),
      .rn2_rd_i      (rn2_rd),
      .need_iq_o     (rn1_need_iq),
      .alloc_rd_o    (rn1_alloc_rd),
      .is_load_o     (rn1_is_load),
      .is_store_o    (rn1_is_store),
      .need_ckpt_o   (rn1_need_ckpt),
      .src_iq_o      (rn1_src_iq),
      .src_grp_o     (rn1_src_grp),
      .src_prev_o    (rn1_src_prev),
      .src_idx_o     (rn1_src_idx),
      .src_preg_o    (rn1_src_preg),
      .src_tag_o     (rn1_src_tag),
      .src_ready_o   (rn1_src_ready),
      .old_grp_o     (rn1_old_grp),
      .old_prev_o    (rn1_old_prev),
      .old_idx_o     (rn1_old_idx),
      .old_preg_o    (rn1_old_preg)
  );

  // ------------------------------------------------------------------------------------
  // RN2 register
  // ------------------------------------------------------------------------------------
  wh_rename_hold #(
      .ClassBits(ClsBits)
  ) i_hold (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .load_i        (rn2_load),
      .take_i        (fire),
      .n_take_i      (n_take),
      .drop_i        (flush || kill),
      .in_valid_i    (decode_i.valid),
      .in_uop_i      (decode_i.uop),
      .in_class_i    (rn1_class),
      .in_src_iq_i   (rn1_src_iq),
      .in_src_grp_i  (rn1_src_grp),
      .in_src_prev_i (rn1_src_prev),
      .in_src_idx_i  (rn1_src_idx),
      .in_src_preg_i (rn1_src_preg),
      .in_src_tag_i  (rn1_src_tag),
      .in_src_ready_i(rn1_src_ready),
      .in_old_grp_i  (rn1_old_grp),
      .in_old_prev_i (rn1_old_prev),
      .in_old_idx_i  (rn1_old_idx),
      .in_old_preg_i (rn1_old_preg),
      .take_rd_preg_i(rd_preg),
      .take_tag_i    (own_tag),
      .wakeup_i      (wakeups),
      .commit_valid_i(commit_rd),
      .commit_preg_i (commit_i.rd_preg),
      .valid_o       (s_valid),
      .uop_o         (s_uop),
      .class_o       (rn2_class),
      .src_iq_o      (rn2_src_iq),
      .src_grp_o     (rn2_src_grp),
      .src_idx_o     (rn2_src_idx),
      .ext_preg_o    (rn2_ext_preg),
      .ext_tag_o     (rn2_ext_tag),
      .ext_ready_o   (rn2_ext_ready),
      .old_grp_o     (rn2_old_grp),
      .old_idx_o     (rn2_old_idx),
      .old_ext_o     (rn2_old_ext)
  );

  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_class
    assign need_iq[j]   = rn2_class[j][ClsIq];
    assign alloc_rd[j]  = rn2_class[j][ClsRd];
    assign is_load[j]   = rn2_class[j][ClsLd];
    assign is_store[j]  = rn2_class[j][ClsSt];
    assign need_ckpt[j] = rn2_class[j][ClsCk];
  end

  // Pairs across rename groups (wh_rename_attach, below)
  logic      [DecodeWidth-1:0]      tail_pending;
  logic      [DecodeWidth-1:0]      tail_here;
  preg_t     [DecodeWidth-1:0]      tail_tag;
  logic      [DecodeWidth-1:0][1:0] tail_from_head;
  logic      [DecodeWidth-1:0]      attached;
  logic      [            2:0]      n_attach;  // width of a performance-event increment
  exec_uop_t [DecodeWidth-1:0]      eu;

  wh_rename_group i_group (
      .cand_i          (cand),
      .uop_i           (s_uop),
      .need_iq_i       (need_iq),
      .alloc_rd_i      (alloc_rd),
      .need_ckpt_i     (need_ckpt),
      .src_iq_i        (rn2_src_iq),
      .src_grp_i       (rn2_src_grp),
      .src_idx_i       (rn2_src_idx),
      .ext_preg_i      (rn2_ext_preg),
      .ext_tag_i       (rn2_ext_tag),
      .ext_ready_i     (rn2_ext_ready),
      .old_grp_i       (rn2_old_grp),
      .old_idx_i       (rn2_old_idx),
      .old_ext_i       (rn2_old_ext),
      .free_preg_i     (free_preg),
      .tail_here_i     (tail_here),
      .tail_tag_i      (tail_tag),
      .alloc_pos_o     (alloc_pos),
      .rd_preg_o       (rd_preg),
      .old_preg_o      (old_preg),
      .own_tag_o       (own_tag),
      .rs_preg_o       (rs_preg),
      .src_valid_o     (src_valid),
      .src_tag_o       (src_tag),
      .src_ready_o     (src_ready),
      .pair_head_o     (pair_head),
      .pair_tail_idx_o (pair_tail_idx),
      .pair_tail_o     (pair_tail),
      .from_head_o     (from_head),
      .pair_src_valid_o(pair_src_valid),
      .pair_src_tag_o  (pair_src_tag),
      .pair_src_ready_o(pair_src_ready)
  );

  // ------------------------------------------------------------------------------------
  // Pairs across rename groups
  // ------------------------------------------------------------------------------------

  wh_rename_attach i_attach (
      .clk_i             (clk_i),
      .rst_i             (rst_i),
      .cand_i            (cand),
      .uop_i             (s_uop),
      .need_iq_i         (need_iq),
      .alloc_rd_i        (alloc_rd),
      .need_ckpt_i       (need_ckpt),
      .pair_head_i       (pair_head),
      .pair_tail_i       (pair_tail),
      .n_take_i          (n_take),
      .group_done_i      (group_done),
      .rn2_load_i        (rn2_load),
      .fire_i            (fire),
      .rd_preg_i         (rd_preg),
      .drop_i            (flush || kill),
      .rn1_valid_i       (decode_i.valid),
      .rn1_uop_i         (decode_i.uop),
      .rn1_need_iq_i     (rn1_need_iq),
      .rn1_need_ckpt_i   (rn1_need_ckpt),
      .rn1_src_iq_i      (rn1_src_iq),
      .rn1_src_prev_i    (rn1_src_prev),
      .rn1_src_idx_i     (rn1_src_idx),
      .tail_pending_o    (tail_pending),
      .tail_here_o       (tail_here),
      .tail_tag_o        (tail_tag),
      .tail_from_head_o  (tail_from_head),
      .attach_o          (attached),
      .eu_i              (eu),
      .src_valid_i       (src_valid),
      .src_tag_i         (src_tag),
      .src_ready_i       (src_ready),
      .attach_valid_o    (iq_o.attach_valid),
      .attach_tail_o     (iq_o.attach_tail),
      .attach_src_valid_o(iq_o.attach_src_valid),
      .attach_src_tag_o  (iq_o.attach_src_tag),
      .attach_src_ready_o(iq_o.attach_src_ready)
  );

  always_comb begin
    n_attach = '0;
    for (int w = 0; w < DecodeWidth; w++) begin
      n_attach = n_attach + 3'(iq_o.attach_valid[w]);
    end
  end

  // ------------------------------------------------------------------------------------
  // Resource check, all or nothing for the run
  // ------------------------------------------------------------------------------------
  logic [   CntWidth-1:0]               n_rd;
  logic [   CntWidth-1:0]               n_load;
  logic [   CntWidth-1:0]               n_store;
  logic [   CntWidth-1:0]               n_ckpt;
  logic [            2:0]               n_pairs;  // width of a performance-event increment
  logic                                 any_iq;
  logic                                 rob_ok;
  logic                                 iq_ok;
  logic                                 lq_ok;
  logic                                 sq_ok;
  logic                                 fl_ok;
  logic                                 ckpt_ok;
  logic                                 serial_ok;
  logic                                 blocked;
  logic                                 stall;
  logic [DecodeWidth-1:0][CntWidth-1:0] load_pos;
  logic [DecodeWidth-1:0][CntWidth-1:0] store_pos;
  logic [DecodeWidth-1:0][CntWidth-1:0] ckpt_pos;

  always_comb begin
    n_rd    = '0;
    n_load  = '0;
    n_store = '0;
    n_ckpt  = '0;
    n_pairs = '0;
    n_take  = '0;
    any_iq  = 1'b0;
    for (int j = 0; j < DecodeWidth; j++) begin
      load_pos[j]  = n_load;
      store_pos[j] = n_store;
      ckpt_pos[j]  = n_ckpt;
      if (cand[j]) begin
        n_take  = n_take + 1'b1;
        n_rd    = n_rd + CntWidth'(alloc_rd[j]);
        n_load  = n_load + CntWidth'(is_load[j]);
        n_store = n_store + CntWidth'(is_store[j]);
        n_ckpt  = n_ckpt + CntWidth'(need_ckpt[j]);
        n_pairs = n_pairs + 3'(pair_head[j]);
        // A tail that attaches to last cycle's pending head takes no entry of its own.
        any_iq  = any_iq || (need_iq[j] && !tail_here[j]);
      end
    end
  end

  assign rob_ok = rob_o.ready;
  assign iq_ok = iq_o.ready || !any_iq;
  assign lq_ok = (LqIdxWidth + 1)'(n_load) <= lsq_o.lq_free;
  assign sq_ok = (SqIdxWidth + 1)'(n_store) <= lsq_o.sq_free;
  assign fl_ok = FlPtrWidth'(n_rd) <= free_count;
  assign ckpt_ok = (CkptWidth + 1)'(n_ckpt) <= ckpt_free_count;
  assign serial_ok = !ser[0] || !commit_i.head_valid;
  assign blocked = serial_wait_q || flush || kill || !serial_ok || load_hold[0];
  assign fire = s_valid[0] && !blocked && rob_ok && iq_ok && lq_ok && sq_ok && fl_ok && ckpt_ok;
  assign take = cand & {DecodeWidth{fire}};
  assign stall = s_valid[0] && !blocked && !fire;

  assign group_done = fire && (cand == s_valid);
  // RN1 passes its group on when RN2 is empty or takes its last slots now.
  assign rn1_advance = (!s_valid[0] || group_done) && !flush && !kill;
  assign decode_i.ready = rn1_advance;
  assign rn2_load = rn1_advance && decode_i.valid[0];

  // Set when a uop that drains after it is taken (the ROB is empty in that cycle and holds it
  // in the next); cleared once the ROB has drained again.
  always_comb begin
    serial_wait_d = serial_wait_q;
    if (flush) begin
      serial_wait_d = 1'b0;
    end else if (fire && ser_after[0]) begin
      serial_wait_d = 1'b1;
    end else if (!commit_i.head_valid) begin
      serial_wait_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      serial_wait_q <= 1'b0;
    end else begin
      serial_wait_q <= serial_wait_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // State updates
  // ------------------------------------------------------------------------------------
  logic     [DecodeWidth-1:0]                 map_we;
  logic     [DecodeWidth-1:0]                 ckpt_we;
  ckpt_t    [DecodeWidth-1:0]                 ckpt_idx;
  logic     [DecodeWidth-1:0][FlPtrWidth-1:0] ckpt_head;
  logic     [DecodeWidth-1:0]                 ckpt_alloc;
  br_mask_t [DecodeWidth-1:0]                 ckpt_alloc_mask;
  areg_t    [DecodeWidth-1:0]                 slot_rd;
  br_mask_t                                   live_mask;
  br_mask_t [DecodeWidth-1:0]                 slot_mask;

  // Branch mask of each slot: the checkpoints of unresolved older branches (this cycle's
  // resolve_mask already cleared) and those the older slots of the run take now.
  always_comb begin
    br_mask_t m;
    m = live_mask;
    for (int j = 0; j < DecodeWidth; j++) begin
      slot_mask[j] = m;
      if (cand[j] && need_ckpt[j]) begin
        m = m | br_mask_bit(ckpt_idx[j]);
      end
    end
  end

  always_comb begin
    ckpt_alloc      = '0;
    ckpt_alloc_mask = '0;
    for (int j = 0; j < DecodeWidth; j++) begin
      slot_rob_id[j] = rob_id_add(rob_o.tail_id, j);
      slot_rd[j]     = s_uop[j].rd;
      map_we[j]      = take[j] && alloc_rd[j];
      ckpt_we[j]     = take[j] && need_ckpt[j];
      ckpt_idx[j]    = ckpt_free_idx[ckpt_pos[j][SlotWidth-1:0]];
      ckpt_head[j]   = fl_head + FlPtrWidth'(alloc_pos[j]) + FlPtrWidth'(alloc_rd[j]);
      if (ckpt_we[j]) begin
        ckpt_alloc[ckpt_pos[j][SlotWidth-1:0]] = 1'b1;
        ckpt_alloc_mask[ckpt_pos[j][SlotWidth-1:0]] = slot_mask[j];
      end
    end
  end

  wh_free_list i_free_list (
      .clk_i               (clk_i),
      .rst_i               (rst_i),
      .alloc_preg_o        (free_preg),
      .free_count_o        (free_count),
      .alloc_en_i          (fire),
      .alloc_count_i       (n_rd),
      .head_o              (fl_head),
      .restore_i           (kill),
      .restore_head_i      (restore_head),
      .flush_i             (flush),
      .free_valid_i        (commit_rd),
      .free_preg_i         (commit_i.old_preg),
      .commit_alloc_count_i(commit_alloc_count)
  );

  wh_rename_map #(
      .HeadWidth(FlPtrWidth)
  ) i_map (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .spec_map_o    (spec_map),
      .spec_we_i     (map_we),
      .spec_areg_i   (slot_rd),
      .spec_preg_i   (rd_preg),
      .ckpt_we_i     (ckpt_we),
      .ckpt_idx_i    (ckpt_idx),
      .ckpt_head_i   (ckpt_head),
      .restore_i     (kill),
      .restore_ckpt_i(flush_i.br_ckpt),
      .restore_head_o(restore_head),
      .flush_i       (flush),
      .commit_we_i   (commit_rd),
      .commit_areg_i (commit_i.rd),
      .commit_preg_i (commit_i.rd_preg)
  );

  wh_busy_table #(
      .NumWakeups(NumWakeups)
  ) i_busy (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .alloc_valid_i   (map_we),
      .alloc_preg_i    (rd_preg),
      .alloc_wake_tag_i(own_tag),
      .wakeup_i        (wakeups),
      .commit_valid_i  (commit_rd),
      .commit_preg_i   (commit_i.rd_preg),
      .ready_o         (preg_ready),
      .wake_tag_o      (wake_tag)
  );

  wh_ckpt_alloc i_ckpt (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .alloc_idx_o   (ckpt_free_idx),
      .free_count_o  (ckpt_free_count),
      .alloc_i       (ckpt_alloc),
      .alloc_mask_i  (ckpt_alloc_mask),
      .live_mask_o   (live_mask),
      .resolve_mask_i(flush_i.resolve_mask),
      .kill_i        (kill),
      .kill_mask_i   (flush_i.kill_mask),
      .flush_i       (flush)
  );

  // ------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------

  wh_rename_write i_write (
      .take_i          (take),
      .uop_i           (s_uop),
      .need_iq_i       (need_iq),
      .alloc_rd_i      (alloc_rd),
      .is_load_i       (is_load),
      .is_store_i      (is_store),
      .need_ckpt_i     (need_ckpt),
      .csr_serial_i    (csr_serial),
      .rd_preg_i       (rd_preg),
      .old_preg_i      (old_preg),
      .own_tag_i       (own_tag),
      .src_valid_i     (src_valid),
      .rs_preg_i       (rs_preg),
      .src_tag_i       (src_tag),
      .src_ready_i     (src_ready),
      .look_preg_i     (rn2_ext_preg),
      .pair_head_i     (pair_head),
      .pair_tail_idx_i (pair_tail_idx),
      .pair_tail_i     (pair_tail),
      .from_head_i     (from_head),
      .pair_src_valid_i(pair_src_valid),
      .pair_src_tag_i  (pair_src_tag),
      .pair_src_ready_i(pair_src_ready),
      .tail_pending_i  (tail_pending),
      .tail_here_i     (tail_here),
      .tail_from_head_i(tail_from_head),
      .attached_i      (attached),
      .rob_id_i        (slot_rob_id),
      .lq_tail_i       (lsq_o.lq_tail),
      .sq_tail_i       (lsq_o.sq_tail),
      .load_pos_i      (load_pos),
      .store_pos_i     (store_pos),
      .ckpt_idx_i      (ckpt_idx),
      .br_mask_i       (slot_mask),
      .eu_o            (eu),
      .iq_valid_o      (iq_o.valid),
      .iq_entry_o      (iq_o.entry),
      .rob_valid_o     (rob_o.valid),
      .rob_entry_o     (rob_o.entry)
  );

  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      lsq_o.load_valid[j]  = take[j] && is_load[j];
      lsq_o.store_valid[j] = take[j] && is_store[j];
      lsq_o.rob_id[j]      = slot_rob_id[j];
      lsq_o.pc[j]          = s_uop[j].pc;
      lsq_o.br_mask[j]     = slot_mask[j];
    end
  end

  // ------------------------------------------------------------------------------------
  // Performance events
  // ------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc                  = '0;
    perf_o.inc[EV_MOP_PAIRED]   = (fire ? n_pairs : 3'd0) + n_attach;
    perf_o.inc[EV_RENAME_STALL] = 3'(stall);
    perf_o.inc[EV_ROB_FULL]     = 3'(stall && !rob_ok);
    perf_o.inc[EV_STALL_IQ]     = 3'(stall && !iq_ok);
    perf_o.inc[EV_LSQ_FULL]     = 3'(stall && !(lq_ok && sq_ok));
  end

endmodule
