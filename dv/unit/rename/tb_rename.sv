// Unit test of wh_rename. Random decode groups (ALU ops, branches, JAL predicted to its target,
// not predicted or to a stale target, JALR, loads, stores,
// serialising CSR and FENCE uops, decode exceptions, marked macro-op pairs) against random
// backpressure from the ROB, issue queue and load/store queues, random commits, branch kills
// and full flushes. The bench plays the ROB, the scheduler (it broadcasts each entry's
// destination tag some cycles after dispatch) and the LSU. A model written from the unit's
// specification keeps the speculative and committed maps, the wake tag of every
// architectural register, checkpoints, the set of free registers and the ready bits, and
// checks every dispatched instruction and issue-queue entry, the all-or-nothing take of each
// run, serialisation, and at the end that no register leaked.
module tb_rename;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned DW = DecodeWidth;
  localparam int unsigned CW = CommitWidth;
  localparam int unsigned NumWake = 7;
  // CSRs the random CSR accesses name: plain ones and ones with side effects.
  localparam logic [11:0] CsrPool[12] = '{
      CSR_SSCRATCH,
      CSR_MSCRATCH,
      CSR_MEPC,
      CSR_MTVEC,
      CSR_MINSTRET,
      12'hB05,
      CSR_MSTATUS,
      CSR_SATP,
      CSR_MIE,
      CSR_MCOUNTEREN,
      12'h324,
      CSR_MWHCTL
  };

  logic clk;
  logic rst;

  wh_decode_if dec ();
  wh_rob_alloc_if rob ();
  wh_dispatch_if iq ();
  wh_lsq_alloc_if lsq ();
  wh_commit_if cm ();
  wh_flush_if fl ();
  wh_wakeup_if #(.N(4)) sw ();
  wh_wakeup_if #(.N(1)) ew ();
  wh_wakeup_if #(.N(2)) lw ();
  wh_perf_if pf ();

  wh_rename dut (
      .clk_i         (clk),
      .rst_i         (rst),
      .decode_i      (dec),
      .rob_o         (rob),
      .iq_o          (iq),
      .lsq_o         (lsq),
      .commit_i      (cm),
      .flush_i       (fl),
      .sched_wakeup_i(sw),
      .exec_wakeup_i (ew),
      .lsu_wakeup_i  (lw),
      .perf_o        (pf)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ------------------------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------------------------
  typedef struct {
    rob_id_t id;
    logic    rd_valid;
    areg_t   rd;
    preg_t   rd_preg;
    preg_t   old_preg;
    logic    has_ckpt;
    ckpt_t   ckpt;
    logic    is_load;
    logic    is_store;
    logic    done;
    logic    serialize;
    logic    is_jal;
    logic    resolved;  // checkpointed branch: resolved as predicted (its checkpoint freed)
  } mrob_t;

  typedef struct {
    int unsigned due;
    rob_id_t     id;         // ROB identifier of the entry (pair: the head)
    rob_id_t     tail_id;    // pair: the tail
    logic        is_pair;
    logic        dst_valid;
    preg_t       dst_tag;
    logic        sent;       // completion happened (tag broadcast when dst_valid)
  } pend_t;

  mrob_t rob_q[$];
  pend_t pend_q[$];
  preg_t m_map[32];
  preg_t m_tag[32];
  preg_t m_cmap[32];
  logic m_free[PhysRegs];
  logic m_ready[PhysRegs];
  preg_t ck_map[int][32];
  preg_t ck_tag[int][32];
  rob_id_t m_tail;
  lq_idx_t lq_head;
  int unsigned lq_count;
  sq_idx_t sq_head;
  int unsigned sq_count;
  logic m_serial_wait;
  logic m_hold;  // loads wait behind a FENCE
  logic m_drain;  // ... and for the store queue to drain
  rob_id_t m_fence_id;  // youngest such FENCE (or the branch that killed it)
  int unsigned n_held;  // cycles a load waited behind a FENCE
  int unsigned n_csr_free;  // CSR accesses taken with younger instructions behind them
  int unsigned n_csr_behind;  // CSR accesses taken with older instructions in flight
  int unsigned cycle;
  int unsigned errors;
  int unsigned n_insts;
  int unsigned n_pairs;
  int unsigned n_kills;
  int unsigned n_jal_kills;
  int unsigned n_flushes;
  int unsigned n_commits;
  int unsigned n_serial;
  int unsigned n_stalls;
  int unsigned n_resets;
  logic draining;
  // Branch masks (architecture, "Branch masks"): the checkpoints owned by unresolved branches.
  br_mask_t m_ck_busy;
  int unsigned n_resolves;  // branches resolved as predicted
  int unsigned n_res_same;  // ops renamed in the cycle one of their older branches resolved
  int unsigned n_multi_kill;  // kills with more than one mispredicted branch in kill_mask
  int unsigned n_reuse;  // checkpoints allocated the cycle after their release
  br_mask_t m_released;  // checkpoints released at the end of the previous cycle

  // Group in RN2 (grp_valid) and how many of its slots were already taken; the group decode
  // offers (dgrp), which RN2 takes when decode_i.ready is high.
  uop_t grp[DW];
  int unsigned grp_n;
  int unsigned grp_start;
  logic grp_valid;
  uop_t dgrp[DW];
  int unsigned dgrp_n;
  int unsigned n_moves;  // groups taken into RN2 in the cycle RN2 took its last slots
  // Pairs across groups (rename specification): heads dispatched with tail_pending in the
  // previous cycle, and this cycle's tails.
  typedef struct {
    int      w;        // head's dispatch slot
    int      t;        // tail's slot in the next group
    preg_t   tag;      // head's register: the pair's tag
    rob_id_t head_id;
  } xpend_t;
  xpend_t xpend_q[$];  // from the previous cycle
  xpend_t xpend_n[$];  // made this cycle
  logic m_formed[DW];  // slot heads a pair formed in its run
  logic m_att[DW];  // slot is a tail attached this cycle
  int m_att_w[DW];
  preg_t m_att_tag[DW];
  int unsigned n_attach;  // tails attached
  int unsigned n_att_miss;  // heads dispatched with tail_pending whose tail was not attached
  int unsigned n_xmarks;  // heads marked across groups
  logic m_move;  // RN1's group moves to RN2 in this cycle

  function automatic rob_id_t id_add(rob_id_t id, int unsigned off);
    rob_id_t     r;
    int unsigned s;
    s = int'(id.idx) + off;
    r = id;
    if (s >= RobEntries) begin
      r.idx  = RobIdxWidth'(s - RobEntries);
      r.wrap = !id.wrap;
    end else begin
      r.idx = RobIdxWidth'(s);
    end
    return r;
  endfunction

  function automatic int unsigned count_free();
    int unsigned n;
    n = 0;
    for (int p = 0; p < PhysRegs; p++) n += int'(m_free[p]);
    return n;
  endfunction

  function automatic int unsigned ckpts_busy();
    return $countones(m_ck_busy);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------
  function automatic areg_t rnd_reg();
    return areg_t'($urandom_range(0, 7));
  endfunction

  function automatic uop_t rnd_uop(int unsigned slot);
    uop_t        u;
    int unsigned k;
    u       = '0;
    u.pc    = 64'h8000_0000 + 64'(cycle * 16 + slot * 4);
    u.instr = $urandom();
    u.fu    = FU_ALU;
    u.op    = OP_ADD;
    u.rs1   = rnd_reg();
    u.rs2   = rnd_reg();
    u.rd    = rnd_reg();
    k       = $urandom_range(0, 99);
    if (k < 55) begin
      u.fu       = FU_ALU;
      u.src2_imm = $urandom_range(0, 2) == 0;
    end else if (k < 65) begin
      u.fu = FU_BRU;
      u.op = OP_BEQ;
      u.rd = '0;
    end else if (k < 68) begin
      int unsigned how;
      u.fu = FU_BRU;
      u.op = OP_JAL;
      u.rs1 = '0;
      u.rs2 = '0;
      u.imm = {{12{1'($urandom_range(0, 1))}}, 19'($urandom()), 1'b0};
      // Predicted taken to its target (half of them), not predicted (a BTB miss), or
      // predicted taken to another address (a stale BTB target).
      how = $urandom_range(0, 3);
      u.pred_taken = how != 0;
      u.pred_target = u.pc + sext32(u.imm);
      if (how == 1) u.pred_target = u.pred_target + 64'(2 * $urandom_range(1, 1000));
    end else if (k < 71) begin
      u.fu  = FU_BRU;
      u.op  = OP_JALR;
      u.rs2 = '0;
    end else if (k < 81) begin
      u.fu  = FU_LD;
      u.op  = OP_LOAD;
      u.rs2 = '0;
    end else if (k < 90) begin
      u.fu = FU_ST;
      u.op = OP_STORE;
      u.rd = '0;
    end else if (k < 93) begin
      u.fu = FU_MUL;
      u.op = OP_MUL;
    end else if (k < 95) begin
      u.fu        = FU_CSR;
      u.op        = op_e'(int'(OP_CSRRW) + $urandom_range(0, 2));
      u.rs2       = '0;
      u.serialize = 1'b1;  // decode marks every CSR access
      u.src2_imm  = 1'($urandom_range(0, 1));  // immediate form: the uimm in the rs1 field
      u.imm       = {20'd0, CsrPool[$urandom_range(0, $size(CsrPool)-1)]};
      if ($urandom_range(0, 2) == 0) u.rs1 = '0;
    end else if (k < 97) begin
      u.fu = FU_SYS;
      u.op = OP_FENCE;
      u.rs1 = '0;
      u.rs2 = '0;
      u.rd = '0;
      // FENCE with random predecessor and successor sets (decode does not serialise it), or
      // a serialising system instruction (FENCE.I).
      u.instr[31:20] = {4'b0000, 4'($urandom()), 4'($urandom())};
      if ($urandom_range(0, 2) == 0) begin
        u.op        = OP_FENCE_I;
        u.serialize = 1'b1;
      end
    end else if (k < 98) begin
      u.exc_valid = 1'b1;
      u.exc_cause = EXC_ILLEGAL_INSTR;
      // A fetch fault, on the second half of the instruction now and then.
      if ($urandom_range(0, 1) == 0) begin
        u.exc_cause = EXC_INSTR_PAGE_FAULT;
        u.exc_upper = 1'($urandom_range(0, 1));
      end
    end
    if (u.fu == FU_ALU && u.src2_imm) u.rs2 = '0;
    u.rs1_valid = (u.rs1 != 0) && !(u.fu == FU_CSR && u.src2_imm);
    u.rs2_valid = (u.rs2 != 0);
    u.rd_valid  = (u.rd != 0);
    return u;
  endfunction

  function automatic logic tail_kind(uop_t u);
    return !u.exc_valid && ((u.fu == FU_ALU) || (u.fu == FU_ST) ||
                            ((u.fu == FU_BRU) && (u.op == OP_BEQ)));
  endfunction

  task automatic new_group();
    grp_n = $urandom_range(1, DW);
    for (int j = 0; j < DW; j++) grp[j] = rnd_uop(j);
    // Mark pairs: an ALU head with rd and a later tail of a legal kind that reads it.
    for (int h = 0; h < int'(grp_n) - 1; h++) begin
      if (grp[h].fu == FU_ALU && !grp[h].exc_valid && grp[h].rd_valid && !grp[h].mop_tail &&
          !grp[h].mop_head && $urandom_range(
              0, 99
          ) < 60) begin
        int t;
        t = $urandom_range(h + 1, grp_n - 1);
        if (t - h < int'(MopScope) && tail_kind(
                grp[t]
            ) && !grp[t].mop_tail && !grp[t].mop_head) begin
          grp[h].mop_head   = 1'b1;
          grp[h].mop_offset = MopOffsetWidth'(t - h);
          grp[t].mop_tail   = 1'b1;
          if ($urandom_range(0, 3) != 0) begin
            grp[t].rs1       = grp[h].rd;
            grp[t].rs1_valid = 1'b1;
          end
        end
      end
    end
    // Heads whose tail lies past the group (marked in the next group by new_decode_group).
    for (int h = 0; h < int'(grp_n); h++) begin
      if (grp[h].fu == FU_ALU && !grp[h].exc_valid && grp[h].rd_valid && !grp[h].mop_tail &&
          !grp[h].mop_head && $urandom_range(
              0, 99
          ) < 40) begin
        int off;
        off = int'(grp_n) - h + $urandom_range(0, DW - 1);
        if (off < int'(MopScope)) begin
          grp[h].mop_head   = 1'b1;
          grp[h].mop_offset = MopOffsetWidth'(off);
        end
      end
    end
  endtask

  // A new group offered by decode: drawn as above, then moved to dgrp.
  task automatic new_decode_group();
    uop_t        keep   [DW];
    int unsigned keep_n;
    keep   = grp;
    keep_n = grp_n;
    new_group();
    // Tails of the RN2 group's heads that reach past it: mostly dependent on the head.
    if (grp_valid) begin
      for (int h = 0; h < int'(keep_n); h++) begin
        int t;
        t = h + int'(keep[h].mop_offset) - int'(keep_n);
        if (keep[h].mop_head && t >= 0 && t < int'(grp_n)) begin
          if (tail_kind(grp[t]) && !grp[t].mop_tail && !grp[t].mop_head) begin
            grp[t].mop_tail = 1'b1;
            n_xmarks++;
            if ($urandom_range(0, 5) != 0) begin
              if ($urandom_range(0, 1) == 0) begin
                grp[t].rs1       = keep[h].rd;
                grp[t].rs1_valid = 1'b1;
              end else begin
                grp[t].rs2       = keep[h].rd;
                grp[t].rs2_valid = 1'b1;
                if (grp[t].fu == FU_ALU) grp[t].src2_imm = 1'b0;
              end
            end
          end
        end
      end
    end
    dgrp   = grp;
    dgrp_n = grp_n;
    grp    = keep;
    grp_n  = keep_n;
  endtask

  // RN2 takes decode's group; decode offers the next one.
  task automatic rn2_take_group();
    grp       = dgrp;
    grp_n     = dgrp_n;
    grp_start = 0;
    grp_valid = 1'b1;
    new_decode_group();
  endtask

  // ------------------------------------------------------------------------------------
  // Expected behaviour of one cycle
  // ------------------------------------------------------------------------------------
  // Cycle inputs chosen by the bench
  logic                      kill_c;
  logic                      kill_jal_c;
  rob_id_t                   kill_id_c;
  ckpt_t                     kill_ckpt_c;
  logic                      flush_c;
  int unsigned               ncommit_c;
  wakeup_t     [NumWake-1:0] wake_c;
  logic                      rob_ready_c;
  logic                      head_valid_c;
  rob_id_t                   head_id_c;
  logic                      sq_empty_c;
  logic                      iq_ready_c;
  br_mask_t                  kill_mask_c;
  br_mask_t                  resolve_mask_c;

  function automatic logic woken_now(preg_t t);
    for (int w = 0; w < NumWake; w++) if (wake_c[w].valid && wake_c[w].tag == t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic need_iq(uop_t u);
    return !u.exc_valid && u.fu != FU_SYS;
  endfunction

  // Ordering rules of the rename specification. A system instruction marked serialising, and
  // a CSR write other than to the registers listed in plain_csr, is taken only into an empty
  // ROB, alone, and nothing follows it until the ROB is empty again. Every other CSR access is
  // taken like an ordinary instruction, with older ones in flight and younger ones after it.
  // A load, LR, SC or AMO after a FENCE whose successor set has R or I and whose predecessor
  // set is not empty waits
  // until that FENCE has retired and, with W or O in the predecessor set, the store queue is
  // empty.
  function automatic logic plain_csr(logic [11:0] a);
    return a inside {CSR_SSCRATCH, CSR_SEPC, CSR_SCAUSE, CSR_STVAL, CSR_STVEC, CSR_MSCRATCH,
                     CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MTVEC, CSR_MEDELEG, CSR_DPC,
                     CSR_DSCRATCH0, CSR_MCYCLE, CSR_MINSTRET} ||
           (a >= CSR_MHPMCOUNTER3 && a <= 12'hB1F);
  endfunction

  function automatic logic is_csr(uop_t u);
    return !u.exc_valid && u.fu == FU_CSR;
  endfunction

  function automatic logic csr_serial(uop_t u);
    logic writes;
    writes = u.op == OP_CSRRW || u.rs1 != 0;
    return is_csr(u) && writes && !plain_csr(u.imm[11:0]);
  endfunction

  function automatic logic drains_before(uop_t u);
    return csr_serial(u) || (!u.exc_valid && !is_csr(u) && u.serialize);
  endfunction

  function automatic logic drains_after(uop_t u);
    return csr_serial(u) || (!u.exc_valid && !is_csr(u) && u.serialize);
  endfunction

  function automatic logic fence_orders(uop_t u);
    logic [3:0] pred;
    logic [3:0] succ;
    pred = u.instr[27:24];
    succ = u.instr[23:20];
    return !u.exc_valid && u.fu == FU_SYS && u.op == OP_FENCE && (succ[3] || succ[1]) && pred != 0;
  endfunction

  function automatic logic fence_drains(uop_t u);
    return fence_orders(u) && (u.instr[26] || u.instr[24]);
  endfunction

  function automatic logic ordered_load(uop_t u);
    return !u.exc_valid && (u.fu == FU_LD || (u.fu == FU_ST && u.op != OP_STORE));
  endfunction

  // A JAL predicted taken to pc + imm cannot mispredict; any other JAL can (the branch unit
  // checks its target), so it needs a checkpoint as a conditional branch does.
  function automatic logic need_ckpt(uop_t u);
    logic jal_sure;
    jal_sure = u.op == OP_JAL && u.pred_taken && u.pred_target == u.pc + sext32(u.imm);
    return need_iq(u) && u.fu == FU_BRU && !jal_sure;
  endfunction

  // Check one taken run against the model and update the model.
  task automatic take_run(int unsigned n);
    uop_t        u;
    logic        formed   [DW];
    int          tail_of  [DW];
    preg_t       prs      [DW] [2];
    preg_t       pair_tag [DW];
    int unsigned loads;
    int unsigned stores;
    int unsigned iq_slot;
    br_mask_t    run_mask;
    logic        exp_pend [DW];
    // Pair formation from the specification.
    for (int j = 0; j < DW; j++) begin
      formed[j]  = 1'b0;
      tail_of[j] = -1;
    end
    for (int h = 0; h < int'(n); h++) begin
      uop_t hu;
      int   t;
      hu = grp[grp_start+h];
      t  = h + int'(hu.mop_offset);
      if (hu.mop_head && hu.mop_offset != 0 && t < int'(n) && grp[grp_start+t].mop_tail && need_iq(
              hu
          ) && need_iq(
              grp[grp_start+t]
          )) begin
        logic brk;
        brk = 1'b0;
        for (int m = h + 1; m < t; m++) brk |= need_ckpt(grp[grp_start+m]);
        if (!brk && ext_sources(h, t) <= IqSources) begin
          formed[h]  = 1'b1;
          tail_of[h] = t;
        end
      end
    end
    for (int j = 0; j < DW; j++) m_formed[j] = formed[j];
    // Heads whose tail is in the group RN1 passes on in this cycle (dispatched with
    // tail_pending): the run ends the group, the tail is marked, needs the issue queue, is not a
    // head, reads the head's result with no redefinition between, and no checkpointed branch
    // lies between them.
    for (int h = 0; h < DW; h++) begin
      uop_t hu;
      int   t;
      logic ok;
      exp_pend[h] = 1'b0;
      if (h >= int'(n)) continue;
      hu = grp[grp_start+h];
      t = grp_start + h + int'(hu.mop_offset) - int'(grp_n);
      ok = m_move && (grp_start + n == grp_n) && hu.mop_head && need_iq(hu) && hu.rd_valid &&
          !formed[h] && t >= 0 && t < int'(dgrp_n);
      if (ok) begin
        uop_t tu;
        logic reads;
        tu = dgrp[t];
        ok = tu.mop_tail && !tu.mop_head && need_iq(tu);
        // Not the tail of a head of its own group.
        for (int m = 0; m < t; m++) ok &= !(dgrp[m].mop_head && m + int'(dgrp[m].mop_offset) == t);
        for (int m = grp_start + h + 1; m < int'(grp_n); m++) begin
          ok &= !need_ckpt(grp[m]);
          ok &= !(need_iq(grp[m]) && grp[m].rd_valid && grp[m].rd == hu.rd);
        end
        for (int m = 0; m < t; m++) begin
          ok &= !need_ckpt(dgrp[m]);
          ok &= !(need_iq(dgrp[m]) && dgrp[m].rd_valid && dgrp[m].rd == hu.rd);
        end
        reads = (tu.rs1_valid && tu.rs1 == hu.rd) || (tu.rs2_valid && tu.rs2 == hu.rd);
        ok &= reads;
        if (ok) xpend_n.push_back('{w: h, t: t, tag: '0, head_id: id_add(m_tail, h)});
      end
      exp_pend[h] = ok;
    end
    loads = 0;
    stores = 0;
    // Branch mask of the run: live checkpoints less this cycle's resolutions, then the
    // checkpoints older slots of the run take.
    run_mask = m_ck_busy & ~resolve_mask_c;
    if ((m_ck_busy & resolve_mask_c) != 0) n_res_same++;
    for (int j = 0; j < int'(n); j++) begin
      rob_alloc_t e;
      exec_uop_t  x;
      logic       is_tail;
      int         head_of;
      u       = grp[grp_start+j];
      e       = rob.entry[j];
      is_tail = 1'b0;
      head_of = -1;
      for (int h = 0; h < j; h++) begin
        if (formed[h] && tail_of[h] == j) begin
          is_tail = 1'b1;
          head_of = h;
        end
      end
      if (!rob.valid[j]) fail($sformatf("slot %0d of the run not written to the ROB", j));
      if (e.pc != u.pc) fail($sformatf("slot %0d ROB pc mismatch", j));
      if (e.rd_valid != (u.rd_valid && need_iq(u))) fail("ROB rd_valid mismatch");
      if (e.has_ckpt != need_ckpt(u)) fail("ROB has_ckpt mismatch");
      if (e.serialize != csr_serial(u)) fail("ROB serialize mismatch");
      if (e.br_taken != u.pred_taken) fail("ROB br_taken mismatch");
      if (e.exc_valid != u.exc_valid || (u.exc_valid && (e.exc_cause != u.exc_cause ||
                                                         e.exc_upper != u.exc_upper)))
        fail("ROB exception fields differ from the decoded uop");
      if (e.is_load != (need_iq(u) && u.fu == FU_LD)) fail("ROB is_load mismatch");
      if (e.is_store != (need_iq(u) && u.fu == FU_ST)) fail("ROB is_store mismatch");
      // Source registers read the map before this instruction's own write.
      prs[j][0] = u.rs1_valid ? m_map[u.rs1] : '0;
      prs[j][1] = u.rs2_valid ? m_map[u.rs2] : '0;
      // Destination: a free register, previous mapping from the model.
      if (e.rd_valid) begin
        if (e.rd_preg == 0 || !m_free[e.rd_preg])
          fail($sformatf("allocated p%0d is not free", e.rd_preg));
        if (e.old_preg != m_map[u.rd])
          fail($sformatf("old_preg p%0d expected p%0d (x%0d)", e.old_preg, m_map[u.rd], u.rd));
        m_free[e.rd_preg] = 1'b0;
      end
      if (e.mop_head != (formed[j] || exp_pend[j]))
        fail($sformatf("slot %0d mop_head expected %0d", j, formed[j] || exp_pend[j]));
      if (e.mop_tail != (is_tail || m_att[j]))
        fail($sformatf("slot %0d mop_tail expected %0d", j, is_tail || m_att[j]));
      if (exp_pend[j] && e.rd_valid) begin
        foreach (xpend_n[i]) if (xpend_n[i].w == j) xpend_n[i].tag = e.rd_preg;
      end
      // Issue-queue entry.
      if (need_iq(u)) begin
        x = is_tail ? iq.entry[head_of].tail : iq.entry[j].head;
        if (m_att[j]) x = iq.attach_tail[m_att_w[j]];
        if (is_tail || m_att[j]) begin
          if (iq.valid[j]) fail("pair tail has its own issue-queue entry");
        end else begin
          if (!iq.valid[j]) fail($sformatf("slot %0d has no issue-queue entry", j));
          if (iq.entry[j].is_pair != formed[j]) fail("is_pair mismatch");
          if (iq.entry[j].tail_pending != exp_pend[j])
            fail($sformatf(
                 "slot %0d tail_pending %0d expected %0d", j, iq.entry[j].tail_pending, exp_pend[j]
                 ));
        end
        if (m_att[j]) begin
          logic fh1;
          logic fh2;
          fh1 = u.rs1_valid && prs[j][0] == m_att_tag[j];
          fh2 = u.rs2_valid && prs[j][1] == m_att_tag[j];
          if (x.rs1_from_head != fh1 || x.rs2_from_head != fh2)
            fail($sformatf(
                 "attached tail from_head %0d%0d expected %0d%0d",
                 x.rs1_from_head,
                 x.rs2_from_head,
                 fh1,
                 fh2
                 ));
        end
        if (u.rs1_valid && x.rs1_preg != prs[j][0]) fail("rs1_preg mismatch");
        if (u.rs2_valid && x.rs2_preg != prs[j][1]) fail("rs2_preg mismatch");
        if (x.rob_id != id_add(m_tail, j)) fail("exec rob_id mismatch");
        if (x.has_ckpt != need_ckpt(u)) fail("exec has_ckpt mismatch");
        if (x.br_mask != run_mask)
          fail($sformatf("slot %0d br_mask %h expected %h", j, x.br_mask, run_mask));
        if ((u.fu == FU_LD || u.fu == FU_ST) && lsq.br_mask[j] != run_mask)
          fail($sformatf("slot %0d LSQ br_mask %h expected %h", j, lsq.br_mask[j], run_mask));
        if (u.fu == FU_CSR && u.src2_imm && x.imm[16:12] != u.rs1)
          fail("CSR uimm not in imm[16:12]");
        if (x.rd_valid != e.rd_valid || (e.rd_valid && x.rd_preg != e.rd_preg))
          fail("exec rd mismatch");
        if (u.fu == FU_LD && x.lq_idx != LqIdxWidth'((lq_head + lq_count + loads) % LqEntries))
          fail("lq_idx mismatch");
        if ((u.fu == FU_LD || u.fu == FU_ST) &&
            x.sq_idx != SqIdxWidth'((sq_head + sq_count + stores) % SqEntries))
          fail("sq_idx mismatch");
        if (is_tail) begin
          logic fh1;
          logic fh2;
          fh1 = u.rs1_valid && rob.entry[head_of].rd_valid &&
                prs[j][0] == rob.entry[head_of].rd_preg;
          fh2 = u.rs2_valid && rob.entry[head_of].rd_valid &&
                prs[j][1] == rob.entry[head_of].rd_preg;
          if (x.rs1_from_head != fh1 || x.rs2_from_head != fh2) fail("from_head mismatch");
        end
        if (u.fu == FU_LD) loads++;
        if (u.fu == FU_ST) stores++;
      end else if (iq.valid[j]) begin
        fail("uop without execution got an issue-queue entry");
      end
      // Map update after the instruction; a pair head's readers wait on the pair tag.
      if (formed[j]) begin
        int t;
        t           = tail_of[j];
        pair_tag[j] = rob.entry[t].rd_valid ? rob.entry[t].rd_preg : e.rd_preg;
      end
      if (e.rd_valid) begin
        m_map[u.rd]        = e.rd_preg;
        m_tag[u.rd]        = formed[j] ? pair_tag[j] : (m_att[j] ? m_att_tag[j] : e.rd_preg);
        m_ready[e.rd_preg] = 1'b0;
      end
      if (need_ckpt(u)) begin
        int key;
        key = int'(id_add(m_tail, j).idx);
        for (int r = 0; r < 32; r++) begin
          ck_map[key][r] = m_map[r];
          ck_tag[key][r] = m_tag[r];
        end
      end
      rob_q.push_back('{id: id_add(m_tail, j), rd_valid: e.rd_valid, rd: u.rd,
                      rd_preg: e.rd_preg, old_preg: e.old_preg, has_ckpt: e.has_ckpt,
                      ckpt: e.ckpt, is_load: e.is_load, is_store: e.is_store, done: !need_iq(u),
                      serialize: u.serialize, is_jal: u.fu == FU_BRU && u.op == OP_JAL,
                      resolved: 1'b0});
      if (e.has_ckpt) begin
        // A checkpoint still owned, or resolved in this very cycle, is not free yet.
        if (m_ck_busy[e.ckpt] || run_mask[e.ckpt])
          fail($sformatf("checkpoint %0d allocated while in use", e.ckpt));
        if (need_iq(u) && x.ckpt != e.ckpt) fail("exec ckpt differs from the ROB's");
        if (m_released[e.ckpt]) n_reuse++;
        run_mask[e.ckpt]  = 1'b1;
        m_ck_busy[e.ckpt] = 1'b1;
      end
    end
    if (rob.valid[n] === 1'b1 && n < DW) fail("ROB written beyond the run");
    // Issue-queue sources and destinations, with the tags of the model (checked after the
    // whole run, from the per-slot maps captured above).
    n_insts += n;
  endtask

  // Sources of the issue-queue entries of a run, checked against the model maps as they
  // were before the run (m_map_pre / m_tag_pre, updated slot by slot here).
  task automatic check_sources(int unsigned n, preg_t map_pre[32], preg_t tag_pre[32],
                               logic ready_pre[PhysRegs]);
    preg_t mp [      32];
    preg_t mt [      32];
    logic  rdy[PhysRegs];
    mp  = map_pre;
    mt  = tag_pre;
    rdy = ready_pre;
    for (int j = 0; j < int'(n); j++) begin
      uop_t       u;
      rob_alloc_t e;
      u = grp[grp_start+j];
      e = rob.entry[j];
      if (iq.valid[j]) begin
        iq_dispatch_t d;
        preg_t        want_tag [$];
        logic         want_rdy [$];
        logic         want_val [$];
        preg_t        seen_preg[$];
        uop_t         us       [2];
        int           ns;
        d     = iq.entry[j];
        us[0] = u;
        ns    = 1;
        if (d.is_pair) begin
          us[1] = grp[grp_start + j + int'(u.mop_offset)];
          ns    = 2;
        end
        for (int k = 0; k < ns; k++) begin
          for (int s = 0; s < 2; s++) begin
            logic  v;
            areg_t a;
            preg_t p;
            logic  dup;
            v = (s == 0) ? us[k].rs1_valid : us[k].rs2_valid;
            a = (s == 0) ? us[k].rs1 : us[k].rs2;
            if (!v) begin
              // A single op keeps its sources in place: rs1 in entry 0, rs2 in entry 1.
              if (!d.is_pair) begin
                want_tag.push_back('0);
                want_rdy.push_back(1'b1);
                want_val.push_back(1'b0);
              end
              continue;
            end
            // The tail's read of the head's result is internal to the pair.
            if (k == 1 && e.rd_valid && a == u.rd) begin
              logic between;
              between = 1'b0;
              for (int m = j + 1; m < j + int'(u.mop_offset); m++)
              between |= grp[grp_start+m].rd_valid && need_iq(
                  grp[grp_start+m]
              ) && grp[grp_start+m].rd == a;
              if (!between) continue;
            end
            p   = (k == 1) ? tail_view_map(j, int'(u.mop_offset), a, mp) : mp[a];
            dup = 1'b0;
            if (d.is_pair) foreach (seen_preg[i]) dup |= (seen_preg[i] == p);
            if (dup) continue;
            seen_preg.push_back(p);
            want_tag.push_back((k == 1) ? tail_view_tag(j, int'(u.mop_offset), a, mt) : mt[a]);
            want_val.push_back(1'b1);
            want_rdy.push_back(1'b0);
            want_rdy[$] = rdy[want_tag[$]] || rdy[p] || woken_now(want_tag[$]);
            // A source written earlier in the run is not ready.
            for (int m = 0; m < ((k == 1) ? j + int'(u.mop_offset) : j); m++)
            if (rob.entry[m].rd_valid && rob.entry[m].rd_preg == p) want_rdy[$] = 1'b0;
          end
        end
        for (int s = 0; s < IqSources; s++) begin
          logic v_exp;
          v_exp = (s < want_tag.size()) && want_val[s];
          if (d.src_valid[s] != v_exp)
            fail($sformatf("slot %0d source %0d valid %0d expected %0d", j, s, d.src_valid[s], v_exp
                 ));
          else if (v_exp) begin
            if (d.src_ready[s] != want_rdy[s]) begin
              fail($sformatf(
                   "slot %0d source %0d ready %0d expected %0d", j, s, d.src_ready[s], want_rdy[s]
                   ));
            end
            if (!d.src_ready[s] && d.src_tag[s] != want_tag[s])
              fail($sformatf(
                   "slot %0d source %0d tag p%0d expected p%0d", j, s, d.src_tag[s], want_tag[s]));
          end
        end
        // Destination tag of the entry.
        if (d.is_pair) begin
          rob_alloc_t te;
          te = rob.entry[j+int'(u.mop_offset)];
          if (d.dst_valid != (e.rd_valid || te.rd_valid)) fail("pair dst_valid mismatch");
          if (te.rd_valid && d.dst_tag != te.rd_preg) fail("pair tag is not the tail's");
          if (!te.rd_valid && e.rd_valid && d.dst_tag != e.rd_preg)
            fail("pair tag is not the head's");
          n_pairs++;
        end else begin
          if (d.dst_valid != e.rd_valid) fail("dst_valid mismatch");
          if (e.rd_valid && d.dst_tag != e.rd_preg) fail("dst_tag mismatch");
        end
      end
      if (m_att[j]) begin
        // The attached tail's source not read from the head goes to source 2 of the entry.
        int    w;
        logic  v_exp;
        preg_t t_exp;
        logic  r_exp;
        w     = m_att_w[j];
        v_exp = 1'b0;
        t_exp = '0;
        r_exp = 1'b1;
        for (int s = 0; s < 2; s++) begin
          logic  v;
          areg_t a;
          v = (s == 0) ? u.rs1_valid : u.rs2_valid;
          a = (s == 0) ? u.rs1 : u.rs2;
          if (v && mp[a] != m_att_tag[j]) begin
            v_exp = 1'b1;
            t_exp = mt[a];
            r_exp = rdy[mt[a]] || rdy[mp[a]] || woken_now(mt[a]);
            for (int m = 0; m < j; m++)
            if (rob.entry[m].rd_valid && rob.entry[m].rd_preg == mp[a]) r_exp = 1'b0;
          end
        end
        if (iq.attach_src_valid[w] != v_exp)
          fail($sformatf("attach source valid %0d expected %0d", iq.attach_src_valid[w], v_exp));
        else if (v_exp && iq.attach_src_ready[w] != r_exp)
          fail($sformatf("attach source ready %0d expected %0d", iq.attach_src_ready[w], r_exp));
        else if (v_exp && !r_exp && iq.attach_src_tag[w] != t_exp)
          fail($sformatf("attach source tag p%0d expected p%0d", iq.attach_src_tag[w], t_exp));
      end
      if (e.rd_valid) begin
        mp[u.rd]       = e.rd_preg;
        mt[u.rd]       = m_formed[j] ? pair_dst(j) : (m_att[j] ? m_att_tag[j] : e.rd_preg);
        rdy[e.rd_preg] = 1'b0;
      end
    end
  endtask

  // Distinct external sources of a candidate pair (head h, tail t) of the present run, from
  // the model map at the start of the run and the registers the run allocates.
  function automatic int unsigned ext_sources(int h, int t);
    preg_t seen[$];
    int    ks[2];
    ks[0] = h;
    ks[1] = t;
    for (int k = 0; k < 2; k++) begin
      uop_t u;
      u = grp[grp_start+ks[k]];
      for (int s = 0; s < 2; s++) begin
        logic  v;
        areg_t a;
        preg_t p;
        logic  dup;
        v = (s == 0) ? u.rs1_valid : u.rs2_valid;
        a = (s == 0) ? u.rs1 : u.rs2;
        if (!v) continue;
        p = tail_view_map(0, ks[k], a, m_map);
        if (k == 1 && rob.entry[h].rd_valid && p == rob.entry[h].rd_preg) continue;
        dup = 1'b0;
        foreach (seen[i]) dup |= (seen[i] == p);
        if (!dup) seen.push_back(p);
      end
    end
    return seen.size();
  endfunction

  function automatic preg_t pair_dst(int j);
    int t;
    t = j + int'(grp[grp_start+j].mop_offset);
    return rob.entry[t].rd_valid ? rob.entry[t].rd_preg : rob.entry[j].rd_preg;
  endfunction

  // Map and tag a pair's tail sees for register a: the map before the run updated with the
  // slots before the tail.
  function automatic preg_t tail_view_map(int h, int off, areg_t a, preg_t mp[32]);
    preg_t p;
    p = mp[a];
    for (int m = h; m < h + off; m++)
    if (rob.entry[m].rd_valid && grp[grp_start+m].rd == a) p = rob.entry[m].rd_preg;
    return p;
  endfunction

  function automatic preg_t tail_view_tag(int h, int off, areg_t a, preg_t mt[32]);
    preg_t p;
    p = mt[a];
    for (int m = h; m < h + off; m++)
    if (rob.entry[m].rd_valid && grp[grp_start+m].rd == a)
      p = m_formed[m] ? pair_dst(m) : (m_att[m] ? m_att_tag[m] : rob.entry[m].rd_preg);
    return p;
  endfunction

  // ------------------------------------------------------------------------------------
  // Main loop
  // ------------------------------------------------------------------------------------
  task automatic drive_inputs();
    int unsigned ncand;
    // Decode group
    for (int j = 0; j < DW; j++) begin
      dec.valid[j] = (j < int'(dgrp_n)) && !draining;
      dec.uop[j]   = dgrp[j];
    end
    // ROB, IQ, LSQ
    rob_ready_c = (rob_q.size() + DW <= RobEntries) && ($urandom_range(0, 9) != 0);
    iq_ready_c  = $urandom_range(0, 7) != 0;
    rob.ready   = rob_ready_c;
    rob.tail_id = m_tail;
    iq.ready    = iq_ready_c;
    lsq.lq_tail = LqIdxWidth'((lq_head + lq_count) % LqEntries);
    lsq.sq_tail = SqIdxWidth'((sq_head + sq_count) % SqEntries);
    lsq.lq_free = (LqIdxWidth + 1)'(LqEntries - lq_count);
    lsq.sq_free = (SqIdxWidth + 1)'(SqEntries - sq_count);
    // Commits: oldest done entries, at most CW, none in the cycle of a flush decision later
    ncommit_c   = 0;
    if ($urandom_range(0, 3) != 0) begin
      while (ncommit_c < CW && ncommit_c < rob_q.size() && rob_q[ncommit_c].done &&
             (!rob_q[ncommit_c].has_ckpt || rob_q[ncommit_c].resolved))
      ncommit_c++;
      ncommit_c = $urandom_range(0, ncommit_c);
    end
    cm.valid      = '0;
    cm.rd_valid   = '0;
    cm.has_ckpt   = '0;
    cm.is_load    = '0;
    cm.is_store   = '0;
    cm.rd         = '0;
    cm.rd_preg    = '0;
    cm.old_preg   = '0;
    cm.ckpt       = '0;
    cm.ftq_idx    = '0;
    cm.head_valid = rob_q.size() != 0;
    head_valid_c  = cm.head_valid;
    sq_empty_c    = sq_count == 0;
    cm.head_id    = (rob_q.size() != 0) ? rob_q[0].id : m_tail;
    head_id_c     = cm.head_id;
    for (int k = 0; k < int'(ncommit_c); k++) begin
      cm.valid[k]    = 1'b1;
      cm.rd_valid[k] = rob_q[k].rd_valid;
      cm.rd[k]       = rob_q[k].rd;
      cm.rd_preg[k]  = rob_q[k].rd_preg;
      cm.old_preg[k] = rob_q[k].old_preg;
      cm.has_ckpt[k] = rob_q[k].has_ckpt;
      cm.ckpt[k]     = rob_q[k].ckpt;
      cm.is_load[k]  = rob_q[k].is_load;
      cm.is_store[k] = rob_q[k].is_store;
    end
    // Branch resolutions, as the execute unit broadcasts them (architecture, "Branch masks"):
    // each unresolved checkpointed branch resolves once, as predicted (resolve_mask) or as a
    // mispredict (br_kill with kill_mask, which may hold younger mispredicts of the same
    // cycle). A resolution as predicted of a branch that the kill removes is not broadcast.
    // Flush: rare.
    kill_c         = 1'b0;
    kill_jal_c     = 1'b0;
    kill_mask_c    = '0;
    resolve_mask_c = '0;
    flush_c        = ($urandom_range(0, 199) == 0);
    ncand          = 0;
    foreach (rob_q[i]) if (rob_q[i].has_ckpt && !rob_q[i].resolved) ncand++;
    if (ncand != 0 && $urandom_range(0, 24) == 0) begin
      int pick;
      pick = $urandom_range(0, ncand - 1);
      foreach (rob_q[i]) begin
        if (rob_q[i].has_ckpt && !rob_q[i].resolved) begin
          if (pick == 0) begin
            kill_c      = 1'b1;
            kill_id_c   = rob_q[i].id;
            kill_ckpt_c = rob_q[i].ckpt;
            kill_jal_c  = rob_q[i].is_jal;
            kill_mask_c = br_mask_bit(rob_q[i].ckpt);
          end else if (pick < 0 && $urandom_range(0, 2) == 0) begin
            kill_mask_c[rob_q[i].ckpt] = 1'b1;
          end
          pick--;
        end
      end
    end
    foreach (rob_q[i]) begin
      if (rob_q[i].has_ckpt && !rob_q[i].resolved && !kill_mask_c[rob_q[i].ckpt] &&
          !(kill_c && rob_younger(
              rob_q[i].id, kill_id_c
          )) && $urandom_range(
              0, 5
          ) == 0)
        resolve_mask_c[rob_q[i].ckpt] = 1'b1;
    end
    fl.br_kill = kill_c;
    fl.br_rob_id = kill_c ? kill_id_c : '0;
    fl.br_ckpt = kill_c ? kill_ckpt_c : '0;
    fl.kill_mask = kill_mask_c;
    fl.resolve_mask = resolve_mask_c;
    fl.flush_all = flush_c;
    // Wakeups: due entries of the pending list
    wake_c = '0;
    begin
      int w;
      w = 0;
      foreach (pend_q[i]) begin
        pend_q[i].sent = 1'b0;
        if (pend_q[i].due <= cycle && w < NumWake) begin
          pend_q[i].sent = 1'b1;
          if (pend_q[i].dst_valid) begin
            wake_c[w].valid = 1'b1;
            wake_c[w].tag   = pend_q[i].dst_tag;
            w++;
          end
        end
      end
    end
    sw.bus = wake_c[3:0];
    ew.bus = wake_c[4];
    lw.bus = wake_c[6:5];
  endtask

  function automatic int unsigned expected_run();
    int unsigned n;
    logic        fence_seen;
    n          = 0;
    fence_seen = m_hold;
    for (int j = int'(grp_start); j < int'(grp_n); j++) begin
      if (drains_before(grp[j]) && n != 0) break;
      if (ordered_load(grp[j]) && fence_seen) break;
      n++;
      if (drains_after(grp[j])) break;
      fence_seen |= fence_orders(grp[j]);
    end
    return n;
  endfunction

  task automatic model_cycle();
    int unsigned n;
    logic        exp_fire;
    logic        exp_ready;
    logic        exp_move;
    int unsigned nrd;
    int unsigned nld;
    int unsigned nst;
    int unsigned nck;
    logic        anyiq;
    preg_t       map_pre   [      32];
    preg_t       tag_pre   [      32];
    logic        ready_pre [PhysRegs];
    // Expected take of the run
    n     = grp_valid ? expected_run() : 0;
    nrd   = 0;
    nld   = 0;
    nst   = 0;
    nck   = 0;
    anyiq = 1'b0;
    for (int j = 0; j < int'(n); j++) begin
      uop_t u;
      u = grp[grp_start+j];
      nrd += int'(need_iq(u) && u.rd_valid);
      nld += int'(need_iq(u) && u.fu == FU_LD);
      nst += int'(need_iq(u) && u.fu == FU_ST);
      nck += int'(need_ckpt(u));
      // A tail of last cycle's pending head attaches to its entry and needs none of its own.
      begin
        logic attaches;
        attaches = 1'b0;
        foreach (xpend_q[i]) attaches |= (xpend_q[i].t == j);
        anyiq |= need_iq(u) && !attaches;
      end
    end
    exp_fire = (n != 0) && !kill_c && !flush_c && !m_serial_wait && rob_ready_c &&
               (iq_ready_c || !anyiq) && (nld <= LqEntries - lq_count) &&
               (nst <= SqEntries - sq_count) && (nrd <= count_free()) &&
               (nck <= BranchCkpts - ckpts_busy()) &&
               !(drains_before(grp[grp_start]) && rob_q.size() != 0);
    if (grp_valid && n == 0 && ordered_load(grp[grp_start]) && m_hold) n_held++;
    // The FENCE hold ends once the FENCE has retired (it is no longer in flight at the start of
    // the cycle) and, when it drains, the store queue is empty; a kill of the FENCE moves the
    // wait to the killing branch.
    if (m_hold && (!head_valid_c || rob_younger(
            head_id_c, m_fence_id
        )) && (!m_drain || sq_empty_c)) begin
      m_hold  = 1'b0;
      m_drain = 1'b0;
    end
    if (kill_c && !flush_c && m_hold && rob_younger(m_fence_id, kill_id_c)) m_fence_id = kill_id_c;
    if ((rob.valid != '0) != exp_fire)
      fail($sformatf(
           "run of %0d: dispatch %0d expected %0d (free %0d need %0d)",
           n,
           rob.valid != '0,
           exp_fire,
           count_free(),
           nrd
           ));
    if (dut.i_ckpt.free_count_o != (CkptWidth + 1)'(BranchCkpts - ckpts_busy()))
      fail($sformatf(
           "%0d checkpoints free, model %0d", dut.i_ckpt.free_count_o, BranchCkpts - ckpts_busy()));
    if (dut.i_free_list.free_count_o != count_free())
      fail($sformatf(
           "free list holds %0d registers, model %0d", dut.i_free_list.free_count_o, count_free()));
    // Every wakeup bus value of this cycle readies its tag (after the dispatch check).
    map_pre   = m_map;
    tag_pre   = m_tag;
    ready_pre = m_ready;
    // RN1 passes its group on when RN2 is empty or takes its last slots, never in a cycle
    // with a kill or a flush.
    exp_ready = (!grp_valid || (exp_fire && grp_start + n == grp_n)) && !kill_c && !flush_c;
    if (dec.ready !== exp_ready)
      fail($sformatf("decode ready %0d expected %0d", dec.ready, exp_ready));
    exp_move = exp_ready && dec.valid[0];
    m_move   = exp_move;
    if (exp_move && grp_valid) n_moves++;
    // Tails of last cycle's pending heads are attached when this cycle's run takes them.
    for (int j = 0; j < DW; j++) m_att[j] = 1'b0;
    foreach (xpend_q[i]) begin
      if (exp_fire && xpend_q[i].t < int'(n)) begin
        m_att[xpend_q[i].t]     = 1'b1;
        m_att_w[xpend_q[i].t]   = xpend_q[i].w;
        m_att_tag[xpend_q[i].t] = xpend_q[i].tag;
        n_attach++;
        foreach (pend_q[k]) begin
          if (pend_q[k].id == xpend_q[i].head_id) begin
            pend_q[k].is_pair = 1'b1;
            pend_q[k].tail_id = id_add(m_tail, xpend_q[i].t);
          end
        end
      end else begin
        n_att_miss++;
      end
    end
    for (int w = 0; w < DW; w++) begin
      logic want;
      want = 1'b0;
      foreach (xpend_q[i]) want |= m_att[xpend_q[i].t] && xpend_q[i].w == w;
      if (iq.attach_valid[w] !== want)
        fail($sformatf("attach_valid[%0d] %0d expected %0d", w, iq.attach_valid[w], want));
    end
    xpend_q.delete();
    if (exp_fire && (rob.valid != '0)) begin
      take_run(n);
      check_sources(n, map_pre, tag_pre, ready_pre);
      // Pending completions of the new issue-queue entries
      for (int j = 0; j < int'(n); j++) begin
        if (iq.valid[j]) begin
          pend_t p;
          // A head dispatched with tail_pending is not selectable in the next cycle.
          p.due       = cycle + $urandom_range(iq.entry[j].tail_pending ? 2 : 1, 12);
          p.id        = iq.entry[j].head.rob_id;
          p.is_pair   = iq.entry[j].is_pair;
          p.tail_id   = iq.entry[j].tail.rob_id;
          p.dst_valid = iq.entry[j].dst_valid;
          p.dst_tag   = iq.entry[j].dst_tag;
          p.sent      = 1'b0;
          pend_q.push_back(p);
        end
        if (drains_after(grp[grp_start+j])) begin
          m_serial_wait = 1'b1;
          n_serial++;
        end
        if (is_csr(grp[grp_start+j]) && !csr_serial(grp[grp_start+j]) && j + 1 < int'(n))
          n_csr_free++;
        if (is_csr(
                grp[grp_start+j]
            ) && !csr_serial(
                grp[grp_start+j]
            ) && (j > 0 || rob_q.size() > int'(n)))
          n_csr_behind++;
        if (fence_orders(grp[grp_start+j])) begin
          m_hold     = 1'b1;
          m_drain    = m_drain || fence_drains(grp[grp_start+j]);
          m_fence_id = id_add(m_tail, j);
        end
        if (need_iq(grp[grp_start+j]) && grp[grp_start+j].fu == FU_LD) lq_count++;
        if (need_iq(grp[grp_start+j]) && grp[grp_start+j].fu == FU_ST) sq_count++;
      end
      m_tail    = id_add(m_tail, n);
      grp_start = grp_start + n;
      if (grp_start == grp_n) grp_valid = 1'b0;
    end else begin
      if (n != 0 && !kill_c && !flush_c && !m_serial_wait) n_stalls++;
    end
    if (exp_move) rn2_take_group();
    // Wakeups
    for (int w = 0; w < NumWake; w++) if (wake_c[w].valid) m_ready[wake_c[w].tag] = 1'b1;
    for (int i = pend_q.size() - 1; i >= 0; i--) begin
      if (pend_q[i].sent) begin
        foreach (rob_q[k]) begin
          if (rob_q[k].id == pend_q[i].id || (pend_q[i].is_pair && rob_q[k].id ==
                                              pend_q[i].tail_id))
            rob_q[k].done = 1'b1;
        end
        pend_q.delete(i);
      end
    end
    // Checkpoints: allocated above; released at the end of the cycle of their resolution, or
    // of a kill that removes their branch (the mispredicted branch's own included).
    m_released = m_ck_busy & resolve_mask_c;
    foreach (rob_q[i]) begin
      if (rob_q[i].has_ckpt && resolve_mask_c[rob_q[i].ckpt] && !rob_q[i].resolved) begin
        rob_q[i].resolved = 1'b1;
        n_resolves++;
      end
    end
    m_ck_busy = m_ck_busy & ~resolve_mask_c;
    if (kill_c && !flush_c) begin
      if ($countones(kill_mask_c) > 1) n_multi_kill++;
      foreach (rob_q[i]) begin
        if (rob_q[i].has_ckpt && !rob_q[i].resolved && (rob_q[i].id == kill_id_c || rob_younger(
                rob_q[i].id, kill_id_c
            ))) begin
          m_ck_busy[rob_q[i].ckpt]  = 1'b0;
          m_released[rob_q[i].ckpt] = 1'b1;
          rob_q[i].resolved         = 1'b1;  // the mispredicted branch has resolved
        end
      end
    end
    if (flush_c) begin
      m_released = m_ck_busy;
      m_ck_busy  = '0;
    end
    // Commits
    for (int k = 0; k < int'(ncommit_c); k++) begin
      mrob_t c;
      c = rob_q.pop_front();
      if (c.rd_valid) begin
        m_cmap[c.rd]       = c.rd_preg;
        m_free[c.old_preg] = 1'b1;
        m_ready[c.rd_preg] = 1'b1;
      end
      if (c.is_load) begin
        lq_head = LqIdxWidth'((lq_head + 1) % LqEntries);
        lq_count--;
      end
      if (c.is_store) begin
        sq_head = SqIdxWidth'((sq_head + 1) % SqEntries);
        sq_count--;
      end
      if (c.has_ckpt) begin
        ck_map.delete(int'(c.id.idx));
        ck_tag.delete(int'(c.id.idx));
      end
      n_commits++;
    end
    if (m_serial_wait && !head_valid_c && !(exp_fire && rob.valid != '0)) begin
      m_serial_wait = 1'b0;
    end
    // Recovery
    if (flush_c) begin
      foreach (rob_q[i]) if (rob_q[i].rd_valid) m_free[rob_q[i].rd_preg] = 1'b1;
      rob_q.delete();
      pend_q.delete();
      ck_map.delete();
      ck_tag.delete();
      for (int r = 0; r < 32; r++) begin
        m_map[r] = m_cmap[r];
        m_tag[r] = m_cmap[r];
      end
      m_tail        = id_add(m_tail, 0);
      lq_count      = 0;
      sq_count      = 0;
      m_serial_wait = 1'b0;
      m_hold        = 1'b0;
      m_drain       = 1'b0;
      grp_valid     = 1'b0;
      new_decode_group();
      n_flushes++;
    end else if (kill_c) begin
      int key;
      key = int'(kill_id_c.idx);
      while (rob_q.size() != 0 && rob_younger(
          rob_q[$].id, kill_id_c
      )) begin
        mrob_t y;
        y = rob_q.pop_back();
        if (y.rd_valid) m_free[y.rd_preg] = 1'b1;
        if (y.is_load) lq_count--;
        if (y.is_store) sq_count--;
        if (y.has_ckpt) begin
          ck_map.delete(int'(y.id.idx));
          ck_tag.delete(int'(y.id.idx));
        end
      end
      for (int i = pend_q.size() - 1; i >= 0; i--)
      if (rob_younger(pend_q[i].id, kill_id_c)) pend_q.delete(i);
      for (int r = 0; r < 32; r++) begin
        m_map[r] = ck_map[key][r];
        m_tag[r] = ck_tag[key][r];
      end
      m_tail = id_add(kill_id_c, 1);
      grp_valid = 1'b0;
      new_decode_group();
      n_kills++;
      if (kill_jal_c) n_jal_kills++;
    end
    // Heads dispatched with tail_pending now wait for their tails in the next cycle; a kill or a
    // flush drops them.
    if (!kill_c && !flush_c) xpend_q = xpend_n;
    xpend_n.delete();
  endtask

  // State after reset: identity maps, registers 32 and up free, everything ready.
  task automatic model_reset();
    for (int r = 0; r < 32; r++) begin
      m_map[r]  = preg_t'(r);
      m_tag[r]  = preg_t'(r);
      m_cmap[r] = preg_t'(r);
    end
    for (int p = 0; p < PhysRegs; p++) begin
      m_free[p]  = p >= 32;
      m_ready[p] = 1'b1;
    end
    m_tail        = '0;
    lq_head       = '0;
    sq_head       = '0;
    lq_count      = 0;
    sq_count      = 0;
    m_serial_wait = 1'b0;
    m_hold        = 1'b0;
    m_drain       = 1'b0;
    m_ck_busy     = '0;
    m_released    = '0;
    xpend_q.delete();
    xpend_n.delete();
    rob_q.delete();
    pend_q.delete();
    ck_map.delete();
    ck_tag.delete();
    grp_valid = 1'b0;
    grp_n     = 0;
    grp_start = 0;
    new_decode_group();
  endtask

  initial begin
    int unsigned seed;
    seed = 32'h5eed_0001;
    void'($urandom(seed));
    errors       = 0;
    n_insts      = 0;
    n_pairs      = 0;
    n_kills      = 0;
    n_jal_kills  = 0;
    n_held       = 0;
    n_csr_free   = 0;
    n_csr_behind = 0;
    n_flushes    = 0;
    n_commits    = 0;
    n_serial     = 0;
    n_stalls     = 0;
    n_resets     = 0;
    n_resolves   = 0;
    n_res_same   = 0;
    n_multi_kill = 0;
    n_reuse      = 0;
    n_moves      = 0;
    n_attach     = 0;
    n_att_miss   = 0;
    n_xmarks     = 0;
    cycle        = 0;
    draining     = 1'b0;
    model_reset();
    rst = 1'b1;
    kill_c = 1'b0;
    flush_c = 1'b0;
    wake_c = '0;
    ncommit_c = 0;
    drive_inputs();
    dec.valid = '0;
    cm.valid = '0;
    fl.br_kill = 1'b0;
    fl.kill_mask = '0;
    fl.resolve_mask = '0;
    fl.flush_all = 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    while (cycle < Cycles + 2000) begin
      @(posedge clk);
      #1;
      cycle++;
      draining = cycle >= Cycles;
      // Reset under traffic: the inputs keep changing while reset is held.
      if (cycle == Cycles / 2) begin
        rst = 1'b1;
        repeat (3) begin
          drive_inputs();
          @(posedge clk);
          #1;
        end
        rst = 1'b0;
        model_reset();
        n_resets++;
      end
      drive_inputs();
      @(negedge clk);
      model_cycle();
      if (cycle > Watchdog) break;
    end
    // After the drain every register is back: commit everything, then check the free count.
    @(posedge clk);
    #1;
    if (rob_q.size() != 0) fail($sformatf("%0d instructions never committed", rob_q.size()));
    if (count_free() != PhysRegs - 32) fail("model leaked registers");
    if (dut.i_free_list.free_count_o != PhysRegs - 32)
      fail($sformatf(
           "free list holds %0d registers after the drain, expected %0d",
           dut.i_free_list.free_count_o,
           PhysRegs - 32
           ));
    $display("rename ordering: %0d cycles a load waited behind a FENCE, %0d CSR accesses %s",
             n_held, n_csr_free, "with younger instructions in their run");
    $display("rename ordering: %0d CSR accesses taken with older instructions in flight",
             n_csr_behind);
    $display("rename masks: %0d resolved, %0d runs beside a resolution, %0d multiple %s %0d",
             n_resolves, n_res_same, n_multi_kill, "mispredicts, checkpoints reused at once",
             n_reuse);
    $display("rename stages: %0d groups moved to RN2 in the cycle it took its last slots", n_moves);
    $display("rename pairs across groups: %0d tails marked, %0d attached, %0d %s", n_xmarks,
             n_attach, n_att_miss, "pending heads left single");
    if (errors == 0 && n_pairs > 500 && n_kills > 100 && n_jal_kills > 10 && n_flushes > 20 &&
        n_serial > 50 && n_held > 100 && n_csr_free > 20 && n_csr_behind > 20 &&
        n_resolves > 1000 && n_res_same > 200 && n_multi_kill > 10 && n_reuse > 100 &&
        n_moves > 1000 && n_attach > 500 && n_att_miss > 50 &&
        n_resets == 1) begin
      $display("PASS rename insts %0d pairs %0d kills %0d (JAL %0d) flushes %0d serial %0d %s %0d",
               n_insts, n_pairs, n_kills, n_jal_kills, n_flushes, n_serial, "stalls", n_stalls);
      $finish;
    end else begin
      $display("FAIL rename errors %0d insts %0d pairs %0d kills %0d (JAL %0d) flushes %0d %s %0d",
               errors, n_insts, n_pairs, n_kills, n_jal_kills, n_flushes, "serial", n_serial);
      $fatal(1);
    end
  end

endmodule
