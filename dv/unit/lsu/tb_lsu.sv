// Unit bench of wh_lsu. The bench plays rename, the scheduler and the ROB around the unit:
// it allocates random memory instructions (loads, stores, AMO, LR/SC, device accesses,
// misaligned and faulting ones) and branches in program order, issues the memory ones to the
// two pipes in random order with random delays (so loads meet older stores of unknown
// address, overlapping and partially overlapping ones), resolves branches with random
// mispredictions (br_kill) and traps on faulting instructions at the head (flush_all), and
// commits in order. Every load value is checked at commit against the architectural memory
// (tb_lsu_mem_pkg::arch_mem), every store drained to the cache model is checked against the
// committed order, and the wakeup/write/completion timing of each load is checked, with the
// speculative wakeup: every load issued with a destination broadcasts in S+2 and cancels in
// S+4 exactly when it does not wake up then. At the
// end the cache model's memory must equal the architectural one. A reset half way through
// the traffic restarts the unit. Loads pass older stores of unknown address, so a load that
// read too early must be reported with refetch (the bench then flushes from it at the head,
// as the ROB does); a missed violation shows as a wrong value at commit. The instruction
// addresses come from small pools, so store sets form and hold loads. A plain store issues
// its address and data parts together or apart in either order. A store data trigger is
// armed (RISC-V External Debug Support, "Trigger Module": mcontrol6 select 1, match 4, action
// 0): a store or SC whose value has (v[31:0] & 0x1f) == 0x0a must trap with a breakpoint
// (tval its address) before it is performed, and before its own misalignment or page fault;
// AMOs are not compared by data. Cache-block operations (cbo.clean/flush/inval/zero) run
// among them, with the privilege and the envcfg registers changed at traps: their
// illegal-instruction cases, faults, drained operation (cbo.inval as flush where CBIE says),
// order and privilege are checked from the CMO specification's rules, and younger loads of a
// zeroed line must read zeros. Prefetch hints (prefetch.r/w) must complete without an
// exception or a register write wherever they point.
// Branch masks and commit (architecture document, "Branch masks", "Commit broadcast"): every
// branch takes a checkpoint at allocation, every instruction carries the bits of the older
// unresolved ones; a resolution in cycle C is broadcast in C (resolve_mask, or kill_mask with
// br_kill for the mispredicted ones), its checkpoint is reallocated from C+1, and the masks
// that allocation and issue present in C still hold the bits resolved in C. The queue
// entries' masks are compared with the bench's every cycle; loads are killed in the cycle
// they arrive from register read and in each pipe stage (counted); commit carries the head
// after the retirements it broadcasts, and up to CommitWidth stores retire in a cycle when
// the trace port is not checked. One PASS or FAIL line.
module tb;
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import tb_lsu_mem_pkg::*;

  parameter int unsigned Seed = 11;
  localparam int unsigned RunCycles = 40000;
  localparam int unsigned Watchdog = 200000;

  logic clk;
  logic rst;

  wh_lsq_alloc_if alloc ();
  wh_agu_if agu ();
  wh_regwrite_if #(.N(2)) ldwb ();
  wh_wakeup_if #(.N(2)) wake ();
  wh_spec_wakeup_if #(.N(2)) spec ();
  wh_complete_if #(.N(3)) cpl ();
  wh_commit_if commit ();
  wh_flush_if flush ();
  wh_tlb_if dtlb0 ();
  wh_tlb_if dtlb1 ();
  wh_dc_load_if dc0 ();
  wh_dc_load_if dc1 ();
  wh_dc_store_if dcs ();
  wh_store_info_if sinfo ();
  wh_ctrl_if ctrl ();
  wh_perf_if perf ();

  // The store data trigger (trigger 0; the others are free).
  localparam logic [31:0] TrigMask = 32'h0000_001F;
  localparam logic [31:0] TrigValue = 32'h0000_000A;
  trig_set_t trig;

  always_comb begin
    trig              = '0;
    trig[0].store     = 1'b1;
    trig[0].select    = 1'b1;
    trig[0].size      = TRIG_SIZE_ANY;
    trig[0].match     = TRIG_MATCH_MASK_LO;
    trig[0].tdata2    = {TrigMask, TrigValue};
    trig[0].napot_ign = '0;
  end

  wh_lsu dut (
      .clk_i        (clk),
      .rst_i        (rst),
      .alloc_i      (alloc),
      .agu_i        (agu),
      .ldwb_o       (ldwb),
      .wakeup_o     (wake),
      .spec_wakeup_o(spec),
      .complete_o   (cpl),
      .commit_i     (commit),
      .flush_i      (flush),
      .dtlb0_o      (dtlb0),
      .dtlb1_o      (dtlb1),
      .dc_ld0_o     (dc0),
      .dc_ld1_o     (dc1),
      .dc_st_o      (dcs),
      .store_info_o (sinfo),
      .ctrl_i       (ctrl),
      .trig_i       (trig),
      .perf_o       (perf)
  );

  logic        st_fire;
  int unsigned tlb_misses;
  int unsigned dc_misses;

  tb_lsu_cache_model u_model (
      .clk_i       (clk),
      .rst_i       (rst),
      .tlb0        (dtlb0),
      .tlb1        (dtlb1),
      .ld0         (dc0),
      .ld1         (dc1),
      .st          (dcs),
      .st_fire_o   (st_fire),
      .tlb_misses_o(tlb_misses),
      .dc_misses_o (dc_misses)
  );

  // Privilege and envcfg: changed only at a trap, when nothing is in flight
  priv_e        cur_priv;
  logic  [63:0] cur_menvcfg;
  logic  [63:0] cur_senvcfg;
  assign ctrl.priv             = cur_priv;
  assign ctrl.ld_st_priv       = cur_priv;
  assign ctrl.menvcfg          = cur_menvcfg;
  assign ctrl.senvcfg          = cur_senvcfg;
  assign ctrl.satp             = '0;
  assign ctrl.sum              = 1'b0;
  assign ctrl.mxr              = 1'b0;
  assign ctrl.grouping_off     = 1'b0;

  assign ctrl.sfence_vma       = 1'b0;
  assign ctrl.sfence_use_vaddr = 1'b0;
  assign ctrl.sfence_vaddr     = '0;
  assign ctrl.sfence_use_asid  = 1'b0;
  assign ctrl.sfence_asid      = '0;

  // ---------------------------------------------------------------------------------------
  // Instruction model
  // ---------------------------------------------------------------------------------------
  typedef enum int {
    K_LOAD,
    K_STORE,
    K_AMO,
    K_LR,
    K_SC,
    K_CBO,
    K_PF,
    K_BRANCH
  } kind_e;

  typedef struct {
    kind_e           kind;
    op_e             op;
    mem_size_e       size;
    bit              sgn;
    longint unsigned addr;
    logic [63:0]     data;
    logic [31:0]     imm;
    bit              rd_valid;
    lq_idx_t         lq_idx;
    sq_idx_t         sq_idx;
    int              ready_at;
    bit              issued;
    bit [1:0]        st_parts;    // plain store: parts issued so far ({data, address})
    bit              done;
    bit              exc;
    exc_cause_e      cause;
    xlen_t           tval;
    bit              has_value;
    xlen_t           value;
    bit              mispredict;
    bit              refetch;
    xlen_t           pc;
    bit              priv;        // executes in M or S mode
    bit              cbo_ill;     // a cache-block operation not allowed where it executes
    op_e             cbo_op;      // ... the operation it performs
    br_mask_t        bmask;       // unresolved older branches (bits resolved by a broadcast
                                  // are cleared at the start of the next cycle)
    int unsigned     ckpt;        // branches: their checkpoint
    int unsigned     alloc_now;   // cycle of allocation
  } ins_t;

  ins_t rob[RobEntries];
  rob_id_t head_id;
  rob_id_t tail_id;
  int unsigned count;
  int unsigned now;
  bit enable;
  bit resv_valid;
  longint unsigned resv_line;
  longint unsigned lr_addr;
  bit lr_pending;
  int unsigned lr_gap;  // instructions between an LR and its SC
  // Branch checkpoints as rename sees them: allocated ones, those freed at the end of this
  // cycle, and the resolutions of this cycle applied to the masks next cycle
  br_mask_t rn_busy;
  br_mask_t pend_free;
  br_mask_t pend_resolve;
  bit multi_store;  // stores retire several a cycle (trace port not checked)
  int unsigned n_kill_in;  // loads issued in the cycle of their kill
  int unsigned n_kill_stage[4];  // loads killed in X, W, R, WB
  int unsigned n_res_alloc;  // allocations holding a bit resolved in their cycle
  int unsigned n_res_entry;  // queue entries holding a bit being resolved
  int unsigned n_multi_st;  // cycles that retired more than one store
  // Committed stores waiting to reach the cache, in order
  typedef struct {
    longint unsigned addr;
    logic [63:0]     wword;
    logic [7:0]      mask;
    bit              uncached;
    op_e             op;        // OP_STORE or the cache-block operation to perform
    bit              priv;      // executed in M or S mode
  } drain_t;
  drain_t drain_q[$];
  bit sinfo_chk;
  bit fence_pending;
  bit sinfo_none;
  rob_id_t sinfo_none_rob;
  int unsigned n_fence;
  int unsigned fence_older;  // committed stores older than the FENCE.I not yet sent
  rob_id_t sinfo_chk_rob;
  xlen_t sinfo_chk_vaddr;
  mem_size_e sinfo_chk_size;
  logic [63:0] sinfo_chk_data;
  // Expected register writes after a wakeup
  bit exp_wb[2];
  preg_t exp_wb_preg[2];
  // Counters
  int unsigned n_commit_ld;
  int unsigned n_commit_st;
  int unsigned n_commit_amo;
  int unsigned n_commit_dev;
  int unsigned n_sc_ok;
  int unsigned n_traps;
  int unsigned n_kills;
  int unsigned n_stlf;
  int unsigned n_spec_hit;
  int unsigned n_spec_cancel;
  int unsigned n_refetch;
  int unsigned n_viol_ev;
  int unsigned n_ss_wait;
  int unsigned n_refill_err;
  int unsigned n_split_parts;  // store parts issued alone
  int unsigned n_trig;  // store data triggers taken
  int unsigned n_trig_fault;  // ... on a store whose address is misaligned or faults
  int unsigned n_cbo[4];  // cache-block operations drained: clean, flush, inval, zero
  int unsigned n_cbo_ill;  // ... that raised an illegal-instruction exception
  int unsigned n_cbo_inv_fl;  // cbo.inval performed as a flush
  int unsigned n_pf;  // prefetch hints committed
  // Speculative broadcasts of the last two cycles, per pipe ([1] the older)
  logic [1:0][1:0] spec_hist_v;
  preg_t [1:0][1:0] spec_hist_tag;
  int unsigned min_lat;
  int agu_cycle[RobEntries];

  function automatic rob_id_t rob_inc(rob_id_t r);
    rob_id_t n = r;
    if (r.idx == RobIdxWidth'(RobEntries - 1)) begin
      n.idx  = '0;
      n.wrap = !r.wrap;
    end else begin
      n.idx = r.idx + 1'b1;
    end
    return n;
  endfunction

  function automatic preg_t preg_of(rob_id_t r);
    return preg_t'(r.idx);
  endfunction

  function automatic logic [7:0] mask_of(mem_size_e size, longint unsigned a);
    unique case (size)
      MEM_B:   return 8'h01 << a[2:0];
      MEM_H:   return 8'h03 << a[2:0];
      MEM_W:   return 8'h0f << a[2:0];
      default: return 8'hff << a[2:0];
    endcase
  endfunction

  function automatic xlen_t extend(logic [63:0] word, longint unsigned a, mem_size_e size, bit sgn);
    logic [63:0] v = word >> (8 * a[2:0]);
    unique case (size)
      MEM_B:   return sgn ? {{56{v[7]}}, v[7:0]} : {56'd0, v[7:0]};
      MEM_H:   return sgn ? {{48{v[15]}}, v[15:0]} : {48'd0, v[15:0]};
      MEM_W:   return sgn ? {{32{v[31]}}, v[31:0]} : {32'd0, v[31:0]};
      default: return v;
    endcase
  endfunction

  // The store data trigger on a store or SC: its value, zero-extended from its size.
  function automatic bit trig_fires(kind_e kind, mem_size_e size, logic [63:0] data);
    logic [63:0] v;
    v = (size == MEM_D) ? data : (data & ((64'd1 << (8 << size)) - 1));
    return ((kind == K_STORE) || (kind == K_SC)) && ((v[31:0] & TrigMask) == TrigValue);
  endfunction

  function automatic bit is_misaligned(mem_size_e size, longint unsigned a);
    return (a & ((longint'(1) << size) - 1)) != 0;
  endfunction

  // CMO specification, "CSR controls": below M, menvcfg must allow the operation; in U mode
  // senvcfg too. CBCFE (bit 6) for clean and flush, CBZE (bit 7) for zero, CBIE (5:4) not 00
  // for inval.
  function automatic bit cbo_illegal(op_e op);
    bit m_ok;
    bit s_ok;
    if (cur_priv == PRIV_M) return 1'b0;
    unique case (op)
      OP_CBO_CLEAN, OP_CBO_FLUSH: begin
        m_ok = cur_menvcfg[6];
        s_ok = cur_senvcfg[6];
      end
      OP_CBO_ZERO: begin
        m_ok = cur_menvcfg[7];
        s_ok = cur_senvcfg[7];
      end
      default: begin
        m_ok = (cur_menvcfg[5:4] != 2'b00);
        s_ok = (cur_senvcfg[5:4] != 2'b00);
      end
    endcase
    return !m_ok || ((cur_priv == PRIV_U) && !s_ok);
  endfunction

  // cbo.inval is performed as a flush when CBIE = 01 in force at the instruction's privilege
  function automatic op_e cbo_performed(op_e op);
    if ((op == OP_CBO_INVAL) && (cur_priv != PRIV_M) &&
        ((cur_menvcfg[5:4] == 2'b01) ||
         ((cur_priv == PRIV_U) && (cur_senvcfg[5:4] == 2'b01)))) begin
      return OP_CBO_FLUSH;
    end
    return op;
  endfunction

  // A new random instruction
  function automatic ins_t gen();
    ins_t i;
    int   k = $urandom_range(99);
    bit   sc_now;
    i = '{
        kind: K_LOAD,
        op: OP_LOAD,
        size: MEM_B,
        cause: EXC_LOAD_ACCESS,
        cbo_op: OP_LOAD,
        default: '0
    };
    i.kind = K_LOAD;
    i.op = OP_LOAD;
    i.size = mem_size_e'($urandom_range(3));
    i.sgn = $urandom_range(1);
    i.addr = TbMemBase + longint'($urandom_range(95));
    i.data = {$urandom(), $urandom()};
    i.imm = 32'($signed($urandom_range(4095)) - 2048);
    i.rd_valid = ($urandom_range(9) != 0);
    i.ready_at = int'(now) + (($urandom_range(3) == 0) ? $urandom_range(40) : $urandom_range(4));
    sc_now = lr_pending && (lr_gap == 0);
    if (lr_pending && (lr_gap != 0)) begin
      lr_gap--;
    end
    if (sc_now) begin
      i.kind     = K_SC;
      i.op       = OP_SC;
      i.size     = ($urandom_range(1) != 0) ? MEM_D : MEM_W;
      i.addr     = ($urandom_range(3) != 0) ? lr_addr : i.addr;
      lr_pending = 1'b0;
    end else if (k < 40) begin
      i.kind = K_LOAD;
    end else if (k < 68) begin
      i.kind = K_STORE;
      i.op   = OP_STORE;
    end else if (k < 72) begin
      op_e ops[9] = '{
          OP_AMOSWAP,
          OP_AMOADD,
          OP_AMOXOR,
          OP_AMOAND,
          OP_AMOOR,
          OP_AMOMIN,
          OP_AMOMAX,
          OP_AMOMINU,
          OP_AMOMAXU
      };
      i.kind = K_AMO;
      i.op   = ops[$urandom_range(8)];
      i.size = ($urandom_range(1) != 0) ? MEM_D : MEM_W;
    end else if (k < 75) begin
      i.kind     = K_LR;
      i.op       = OP_LR;
      i.size     = ($urandom_range(1) != 0) ? MEM_D : MEM_W;
      lr_pending = 1'b1;
      lr_gap     = ($urandom_range(2) == 0) ? $urandom_range(4) : 0;
    end else if (k < 78) begin
      i.kind = K_LOAD;
      i.addr = (($urandom_range(9) == 0) ? TbDevErrBase : TbDevBase) + longint'($urandom_range(63));
    end else if (k < 81) begin
      i.kind = K_STORE;
      i.op = OP_STORE;
      i.addr = (($urandom_range(9) == 0) ? TbDevErrBase : TbDevBase) + longint'($urandom_range(63));
    end else if (k < 83) begin
      i.kind = K_LOAD;
      i.addr = (($urandom_range(1) != 0) ? TbErrBase : TbFaultBase) + longint'($urandom_range(63));
    end else if (k < 84) begin
      i.kind = K_AMO;
      i.op   = OP_AMOADD;
      i.size = MEM_D;
      i.addr = TbErrBase + longint'($urandom_range(63));
    end else begin
      i.kind       = K_BRANCH;
      i.mispredict = ($urandom_range(99) < 25);
    end
    if ((i.kind == K_AMO) || (i.kind == K_LR) || (i.kind == K_SC)) begin
      i.sgn = 1'b1;
    end
    // Natural alignment, except for a few misaligned accesses
    if ($urandom_range(99) >= 3) begin
      i.addr = (i.addr >> i.size) << i.size;
    end
    // A cache-block operation on any byte of a line (rs1, no offset): mostly the loads' and
    // stores' lines, a few faulting or device ones
    if (!sc_now && (i.kind != K_BRANCH) && ($urandom_range(99) < 4)) begin
      op_e cbo_ops[4] = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL, OP_CBO_ZERO};
      int w = $urandom_range(19);
      if (i.kind == K_LR) lr_pending = 1'b0;
      i.kind = K_CBO;
      i.op = cbo_ops[$urandom_range(3)];
      i.size = MEM_D;
      i.sgn = 1'b0;
      i.imm = '0;
      i.rd_valid = 1'b0;
      i.addr     = ((w == 0) ? TbFaultBase : (w == 1) ? TbDevErrBase : (w == 2) ? TbDevBase :
                    TbMemBase) + longint'($urandom_range(95));
    end
    // A prefetch hint (no destination, an offset with imm[4:0] = 0) on any of the bench's
    // regions: it never faults
    if (!sc_now && (i.kind == K_LOAD) && ($urandom_range(99) < 5)) begin
      int w = $urandom_range(9);
      i.kind = K_PF;
      i.op = OP_PREFETCH;
      i.size = MEM_B;
      i.sgn = 1'b0;
      i.imm = i.imm & ~32'h1f;
      i.rd_valid = 1'b0;
      i.addr     = ((w == 0) ? TbFaultBase : (w == 1) ? TbErrBase : (w == 2) ? TbDevBase :
                    TbMemBase) + longint'($urandom_range(95));
    end
    // The privilege and envcfg change only while nothing is in flight: those of now are the
    // instruction's
    i.priv    = (cur_priv != PRIV_U);
    i.cbo_ill = (i.kind == K_CBO) && cbo_illegal(i.op);
    i.cbo_op  = cbo_performed(i.op);
    if (i.kind == K_LR) begin
      lr_addr = i.addr;
    end
    if (i.kind == K_BRANCH) begin
      i.ready_at = int'(now) + 2 + $urandom_range(15);
    end
    // Instruction addresses from small pools (loads and stores apart), so that violations
    // between the same static pairs repeat and train the store-set predictor
    i.pc = 64'h8000_0000 + (uses_sq(i.kind) ? 64'h100 : 64'h0) + 64'($urandom_range(15)) * 4;
    return i;
  endfunction

  function automatic bit is_mem(kind_e k);
    return k != K_BRANCH;
  endfunction

  function automatic bit uses_lq(kind_e k);
    return (k == K_LOAD) || (k == K_LR) || (k == K_PF);
  endfunction

  function automatic bit uses_sq(kind_e k);
    return (k == K_STORE) || (k == K_AMO) || (k == K_SC) || (k == K_CBO);
  endfunction

  // Kill every instruction younger than r
  function automatic void kill_younger(rob_id_t r);
    rob_id_t t = rob_inc(r);
    while (t != tail_id) begin
      if (rob[t.idx].kind == K_BRANCH) pend_free[rob[t.idx].ckpt] = 1'b1;
      count--;
      t = rob_inc(t);
    end
    tail_id = rob_inc(r);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Rename: allocate a group
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      alloc.load_valid  <= '0;
      alloc.store_valid <= '0;
      alloc.rob_id      <= '0;
    end
  end

  // Rename: allocation of a group, decided in the second half of the cycle from the queue
  // tails and free counts of this cycle (as rename sees them combinationally)
  always @(negedge clk) begin
    if (!rst) begin
      allocate();
    end
  end

  task automatic allocate();
    // --- allocation of a new group
    alloc.load_valid  <= '0;
    alloc.store_valid <= '0;
    if (enable && !flush.br_kill && !flush.flush_all && ($urandom_range(
            99
        ) < 60) && (count + DecodeWidth <= RobEntries)) begin
      ins_t    g                                       [DecodeWidth];
      int      nl = 0;
      int      ns = 0;
      int      n = 1 + $urandom_range(DecodeWidth - 1);
      rob_id_t t = tail_id;
      int      nb = 0;
      for (int j = 0; j < n; j++) begin
        g[j] = gen();
        nb += int'(g[j].kind == K_BRANCH);
        nl += uses_lq(g[j].kind);
        ns += uses_sq(g[j].kind);
      end
      if ((nl <= int'(alloc.lq_free)) && (ns <= int'(alloc.sq_free)) && (nb <= $countones(
              ~rn_busy
          ))) begin
        int li = 0;
        int si = 0;
        for (int j = 0; j < n; j++) begin
          // The mask holds every allocated checkpoint, those resolved in this cycle included
          g[j].bmask     = rn_busy;
          g[j].alloc_now = now;
          if ((g[j].kind == K_BRANCH)) begin
            int unsigned c = 0;
            while (rn_busy[c]) c++;
            g[j].ckpt  = c;
            rn_busy[c] = 1'b1;
          end
          alloc.br_mask[j] <= g[j].bmask;
          if ((uses_lq(
                  g[j].kind
              ) || uses_sq(
                  g[j].kind
              )) && ((g[j].bmask & flush.resolve_mask) != '0)) begin
            n_res_alloc++;
          end
          g[j].lq_idx = lq_idx_t'((int'(alloc.lq_tail) + li) % LqEntries);
          g[j].sq_idx = sq_idx_t'((int'(alloc.sq_tail) + si) % SqEntries);
          alloc.load_valid[j]  <= uses_lq(g[j].kind);
          alloc.store_valid[j] <= uses_sq(g[j].kind);
          alloc.rob_id[j]      <= t;
          alloc.pc[j]          <= g[j].pc;
          li += uses_lq(g[j].kind);
          si += uses_sq(g[j].kind);
          rob[t.idx] = g[j];
          t = rob_inc(t);
          count++;
        end
        tail_id = t;
      end else begin
        lr_pending = 1'b0;
      end
    end
    // Checkpoints resolved or killed in this cycle are free from the next one
    rn_busy   = rn_busy & ~pend_free;
    pend_free = '0;
  endtask

  // One cycle of the bench (automatic, so every local starts fresh)
  task automatic step();
    bit       killing;
    bit       trapping;
    rob_id_t  kill_id;
    br_mask_t kmask;
    br_mask_t rmask;
    int       killed_mem[$];
    int       ncommit;
    int       nst;
    rob_id_t  r;
    now = now + 1;

    // --- branch masks: the queue entries hold the bench's masks (as of the previous
    // cycle's broadcasts); then this cycle's view takes the last broadcast's resolutions
    r   = head_id;
    while (r != tail_id) begin
      ins_t e = rob[r.idx];
      if (e.alloc_now + 2 <= now) begin
        if (uses_lq(e.kind) && (dut.u_lq.mask_q[e.lq_idx] != e.bmask)) begin
          $fatal(1, "FAIL lsu: rob %0d load queue entry %0d mask %h, expected %h", r.idx, e.lq_idx,
                 dut.u_lq.mask_q[e.lq_idx], e.bmask);
        end
        if (uses_sq(e.kind) && (dut.u_sq.mask_q[e.sq_idx] != e.bmask)) begin
          $fatal(1, "FAIL lsu: rob %0d store queue entry %0d mask %h, expected %h", r.idx,
                 e.sq_idx, dut.u_sq.mask_q[e.sq_idx], e.bmask);
        end
        if ((uses_lq(
                e.kind
            ) && ((dut.u_lq.mask_q[e.lq_idx] & flush.resolve_mask) != '0)) || (uses_sq(
                e.kind
            ) && ((dut.u_sq.mask_q[e.sq_idx] & flush.resolve_mask) != '0))) begin
          n_res_entry++;
        end
      end
      rob[r.idx].bmask = e.bmask & ~pend_resolve;
      r = rob_inc(r);
    end
    pend_resolve = '0;
    // Loads killed by mask in each pipe stage
    if (dut.gen_pipe[0].u_pipe.x_valid_q && br_mask_killed(
            dut.gen_pipe[0].u_pipe.x_op_q.br_mask, flush.kill_mask
        ) && (dut.gen_pipe[0].u_pipe.x_op_q.kind inside {wh_lsu_pkg::LK_LOAD,
                                                         wh_lsu_pkg::LK_REPLAY_LOAD}))
      n_kill_stage[0]++;
    if (dut.gen_pipe[1].u_pipe.x_valid_q && br_mask_killed(
            dut.gen_pipe[1].u_pipe.x_op_q.br_mask, flush.kill_mask
        ))
      n_kill_stage[0]++;
    if (dut.gen_pipe[0].u_pipe.w_valid_q && br_mask_killed(
            dut.gen_pipe[0].u_pipe.w_op_q.br_mask, flush.kill_mask
        ) && (dut.gen_pipe[0].u_pipe.w_op_q.kind inside {wh_lsu_pkg::LK_LOAD,
                                                         wh_lsu_pkg::LK_REPLAY_LOAD}))
      n_kill_stage[1]++;
    if (dut.gen_pipe[1].u_pipe.w_valid_q && br_mask_killed(
            dut.gen_pipe[1].u_pipe.w_op_q.br_mask, flush.kill_mask
        ))
      n_kill_stage[1]++;
    if (dut.gen_pipe[0].u_pipe.r_valid_q && br_mask_killed(
            dut.gen_pipe[0].u_pipe.r_op_q.br_mask, flush.kill_mask
        ))
      n_kill_stage[2]++;
    if (dut.gen_pipe[1].u_pipe.r_valid_q && br_mask_killed(
            dut.gen_pipe[1].u_pipe.r_op_q.br_mask, flush.kill_mask
        ))
      n_kill_stage[2]++;
    if (dut.gen_pipe[0].u_pipe.wb_valid_q && br_mask_killed(
            dut.gen_pipe[0].u_pipe.wb_mask_q, flush.kill_mask
        ))
      n_kill_stage[3]++;
    if (dut.gen_pipe[1].u_pipe.wb_valid_q && br_mask_killed(
            dut.gen_pipe[1].u_pipe.wb_mask_q, flush.kill_mask
        ))
      n_kill_stage[3]++;

    // --- store information in the cycle a store committed (observed now)
    if (sinfo_chk) begin
      logic [63:0] m;
      m = (sinfo_chk_size == MEM_D) ? '1 : ((64'd1 << (8 << sinfo_chk_size)) - 1);
      if (!sinfo.valid || (sinfo.rob_id != sinfo_chk_rob) || (sinfo.vaddr != sinfo_chk_vaddr) ||
        (sinfo.size != sinfo_chk_size) || (((sinfo.data ^ sinfo_chk_data) & m) != 0)) begin
        $display("sinfo v%0d rob %0d/%0d va %h/%h size %0d/%0d data %h/%h", sinfo.valid,
                 sinfo.rob_id.idx, sinfo_chk_rob.idx, sinfo.vaddr, sinfo_chk_vaddr, sinfo.size,
                 sinfo_chk_size, sinfo.data, sinfo_chk_data);
        $fatal(1, "FAIL lsu: store information for rob %0d wrong", sinfo_chk_rob.idx);
      end
    end
    sinfo_chk = 1'b0;
    // A failed SC shows no store
    if (sinfo_none && sinfo.valid && (sinfo.rob_id == sinfo_none_rob)) begin
      $fatal(1, "FAIL lsu: failed SC rob %0d shown as a store", sinfo_none_rob.idx);
    end
    sinfo_none = 1'b0;

    // --- register writes and wakeups of the previous cycle
    for (int p = 0; p < 2; p++) begin
      if (ldwb.valid[p]) begin
        if (!exp_wb[p] || (ldwb.preg[p] != exp_wb_preg[p])) begin
          $fatal(1, "FAIL lsu: pipe %0d register write of p%0d without its wakeup", p,
                 ldwb.preg[p]);
        end
      end else if (exp_wb[p] && !flush.flush_all && !flush.br_kill) begin
        $fatal(1, "FAIL lsu: pipe %0d wakeup of p%0d not followed by its write", p, exp_wb_preg[p]);
      end
      exp_wb[p]      = wake.bus[p].valid;
      exp_wb_preg[p] = wake.bus[p].tag;
    end
    for (int p = 0; p < 3; p++) begin
      if (cpl.port[p].valid) begin
        rob_id_t c = cpl.port[p].rob_id;
        ins_t    e;
        // The completing instruction must be in flight
        if ((count == 0) || rob_younger(head_id, c) || !rob_younger(tail_id, c)) begin
          $fatal(1, "FAIL lsu: completion on port %0d of rob %0d (refetch %0b) not in flight", p,
                 c.idx, cpl.port[p].refetch);
        end
        e = rob[c.idx];
        // An ordering violation names a load that completed with its value already
        if (cpl.port[p].refetch) begin
          if ((p != 2) || (e.kind != K_LOAD) || !e.done || e.exc || cpl.port[p].exc_valid) begin
            $fatal(1, "FAIL lsu: refetch report on port %0d for rob %0d (%s, done %0d)", p, c.idx,
                   e.kind.name(), e.done);
          end
          rob[c.idx].refetch = 1'b1;
          n_refetch++;
          continue;
        end
        if (e.done) begin
          $fatal(1, "FAIL lsu: second completion of rob %0d", c.idx);
        end
        if ((p == 2) && (e.kind != K_STORE) && (e.kind != K_CBO) && !cpl.port[p].exc_valid) begin
          $fatal(1, "FAIL lsu: store port completion of a %s", e.kind.name());
        end
        e.done  = 1'b1;
        e.exc   = cpl.port[p].exc_valid;
        e.cause = cpl.port[p].exc_cause;
        e.tval  = cpl.port[p].exc_tval;
        if ((p < 2) && ldwb.valid[p]) begin
          if (ldwb.preg[p] != preg_of(c)) begin
            $fatal(1, "FAIL lsu: rob %0d completed with a write of p%0d", c.idx, ldwb.preg[p]);
          end
          e.has_value = 1'b1;
          e.value     = ldwb.data[p];
        end else if ((p < 2) && e.rd_valid && (e.kind != K_STORE) && !e.exc) begin
          $fatal(1, "FAIL lsu: rob %0d completed without its register write", c.idx);
        end
        rob[c.idx] = e;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (ldwb.valid[p] && !cpl.port[p].valid) begin
        $fatal(1, "FAIL lsu: register write on pipe %0d without a completion", p);
      end
    end
    if (perf.inc[EV_STLF] != 0) begin
      n_stlf = n_stlf + perf.inc[EV_STLF];
    end
    n_viol_ev = n_viol_ev + perf.inc[EV_ORDER_VIOLATION];
    n_ss_wait = n_ss_wait + perf.inc[EV_STORESET_WAIT];
    if (dc0.refill_valid && dc0.refill_err) n_refill_err++;
    // Speculative wakeup: one cycle after register read; withdrawn two cycles later unless the
    // load wakes up then.
    for (int p = 0; p < 2; p++) begin
      if (rst) begin
        spec_hist_v[p] = '0;
        continue;
      end
      if (spec_hist_v[p][1]) begin
        logic woke;
        woke = wake.bus[p].valid && (wake.bus[p].tag == spec_hist_tag[p][1]);
        if (spec.cancel[p] == woke) begin
          $fatal(1, "FAIL lsu: pipe %0d cancel %0b for p%0d with wakeup %0b", p, spec.cancel[p],
                 spec_hist_tag[p][1], woke);
        end
        if (woke) n_spec_hit++;
        else n_spec_cancel++;
      end else if (spec.cancel[p]) begin
        $fatal(1, "FAIL lsu: pipe %0d cancel without a speculative broadcast", p);
      end
      if (spec.bus[p].valid) begin
        int lat = int'(now - 1) - agu_cycle[spec.bus[p].tag%RobEntries];
        if (lat != 1) begin
          $fatal(1, "FAIL lsu: speculative wakeup %0d cycles after register read", lat);
        end
      end
      spec_hist_v[p][1]   = spec_hist_v[p][0];
      spec_hist_tag[p][1] = spec_hist_tag[p][0];
      spec_hist_v[p][0]   = spec.bus[p].valid;
      spec_hist_tag[p][0] = spec.bus[p].tag;
    end
    // Load-to-use: the first cycle a hit can broadcast is S+4, three after register read
    for (int p = 0; p < 2; p++) begin
      if (wake.bus[p].valid) begin
        int lat = int'(now - 1) - agu_cycle[wake.bus[p].tag%RobEntries];
        if (lat < 3) begin
          $fatal(1, "FAIL lsu: wakeup %0d cycles after register read", lat);
        end
        if (lat < int'(min_lat)) min_lat = lat;
      end
    end  // --- store port order: each accepted store is the oldest committed one; a FENCE.I clean
    // follows every store committed before it
    if (st_fire && (dcs.req_op == OP_FENCE_I)) begin
      if (!fence_pending || (fence_older != 0)) begin
        $fatal(1, "FAIL lsu: cache clean without FENCE.I or before the older stores");
      end
      fence_pending = 1'b0;
      n_fence++;
    end
    if (st_fire && ((dcs.req_op == OP_STORE) || op_is_cbo(dcs.req_op)) && (fence_older != 0)) begin
      fence_older--;
    end
    if (st_fire && (dcs.req_op == OP_STORE) && dcs.req_uncached) begin
      // A device store is performed when it is the oldest instruction, before it commits
      if ((count == 0) || (rob[head_id.idx].kind != K_STORE) ||
          (xlen_t'(rob[head_id.idx].addr) != xlen_t'(dcs.req_paddr)) || (drain_q.size() != 0)) begin
        $fatal(1, "FAIL lsu: device store %h sent while not the oldest instruction", dcs.req_paddr);
      end
    end
    if (st_fire && op_is_cbo(dcs.req_op)) begin
      drain_t d;
      if (drain_q.size() == 0) begin
        $fatal(1, "FAIL lsu: %s %h sent before it committed", dcs.req_op.name(), dcs.req_paddr);
      end
      d = drain_q.pop_front();
      if ((dcs.req_op != d.op) || ((longint'(dcs.req_paddr) >> 6) != (d.addr >> 6)) ||
          dcs.req_uncached || (dcs.req_priv != d.priv)) begin
        $fatal(1, "FAIL lsu: to the cache %s %h priv %0b, expected %s %h priv %0b",
               dcs.req_op.name(), dcs.req_paddr, dcs.req_priv, d.op.name(), d.addr, d.priv);
      end
    end
    if (st_fire && (dcs.req_op == OP_STORE) && !dcs.req_uncached) begin
      drain_t d;
      if (drain_q.size() == 0) begin
        $fatal(1, "FAIL lsu: store %h sent to the cache before it committed", dcs.req_paddr);
      end
      d = drain_q.pop_front();
      if ((d.op != OP_STORE) || (dcs.req_priv != d.priv)) begin
        $fatal(1, "FAIL lsu: store %h priv %0b sent for %s priv %0b", dcs.req_paddr, dcs.req_priv,
               d.op.name(), d.priv);
      end
      if ((longint'(dcs.req_paddr) != d.addr) || (dcs.req_mask != d.mask) ||
        (dcs.req_uncached != d.uncached) ||
        (((dcs.req_wdata ^ d.wword) & {{8{d.mask[7]}}, {8{d.mask[6]}}, {8{d.mask[5]}},
          {8{d.mask[4]}}, {8{d.mask[3]}}, {8{d.mask[2]}}, {8{d.mask[1]}},
          {8{d.mask[0]}}}) != 0)) begin
        $fatal(1, "FAIL lsu: store to the cache %h/%h/%h, expected %h/%h/%h", dcs.req_paddr,
               dcs.req_mask, dcs.req_wdata, d.addr, d.mask, d.wword);
      end
    end

    // --- this cycle's kill, trap and commits
    killing  = 1'b0;
    trapping = 1'b0;
    ncommit  = 0;
    nst      = 0;
    commit.valid    <= '0;
    commit.is_load  <= '0;
    commit.is_store <= '0;
    multi_store = ($urandom_range(3) == 0);
    r = head_id;
    while ((ncommit < int'(CommitWidth)) && (r != tail_id) && rob[r.idx].done) begin
      ins_t e = rob[r.idx];
      // Refetch: flush from the load (it does not retire) and restart after it
      if (e.refetch) begin
        if (ncommit == 0) begin
          trapping = 1'b1;
        end
        break;
      end
      if (e.exc) begin
        bit exp_exc;
        exc_cause_e exp_cause;
        exp_exc = 1'b1;
        if ((e.kind == K_CBO) && e.cbo_ill) begin
          exp_cause = EXC_ILLEGAL_INSTR;
          n_cbo_ill++;
        end else if ((e.kind == K_CBO) && is_fault(e.addr)) begin
          exp_cause = EXC_STORE_PAGE_FAULT;
        end else if ((e.kind == K_CBO) && (e.addr < TbMemBase)) begin
          // No block of a non-cacheable region can be operated on
          exp_cause = EXC_STORE_ACCESS;
        end else if ((e.kind == K_CBO) || (e.kind == K_PF)) begin
          exp_exc = 1'b0;
        end else if (trig_fires(e.kind, e.size, e.data)) begin
          // The specification's priority: store data triggers before misalignment and faults.
          exp_cause = EXC_BREAKPOINT;
          n_trig++;
          if (is_misaligned(e.size, e.addr) || is_fault(e.addr)) n_trig_fault++;
        end else if (is_misaligned(e.size, e.addr)) begin
          exp_cause = uses_sq(e.kind) ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
        end else if (is_fault(e.addr)) begin
          exp_cause = uses_sq(e.kind) ? EXC_STORE_PAGE_FAULT : EXC_LOAD_PAGE_FAULT;
        end else if (is_err(e.addr)) begin
          exp_cause = uses_sq(e.kind) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
        end else begin
          exp_exc = 1'b0;
        end
        if (!exp_exc || (e.cause != exp_cause) || (e.tval != xlen_t'(e.addr))) begin
          $display("priv now %s menvcfg %h senvcfg %h; instruction's priv %0b illegal %0b",
                   cur_priv.name(), cur_menvcfg, cur_senvcfg, e.priv, e.cbo_ill);
          $fatal(1, "FAIL lsu: rob %0d %s %h: exception %s tval %h unexpected", r.idx,
                 e.kind.name(), e.addr, e.cause.name(), e.tval);
        end
        if (ncommit == 0) begin
          trapping = 1'b1;
        end
        break;
      end
      // One store-queue entry (store, AMO, SC) retires per cycle, as the trace port shows one,
      // except in the cycles that retire several (whose trace is not checked)
      if (uses_sq(e.kind) && (nst > 0) && !multi_store) begin
        break;
      end
      nst += uses_sq(e.kind);
      if ((e.kind == K_CBO) && (e.cbo_ill || is_fault(e.addr) || (e.addr < TbMemBase))) begin
        $fatal(1, "FAIL lsu: rob %0d %s %h completed without its exception", r.idx, e.op.name(),
               e.addr);
      end
      if (is_mem(
              e.kind
          ) && (e.kind != K_CBO) && (e.kind != K_PF) && !is_misaligned(
              e.size, e.addr
          ) && (is_fault(
              e.addr
          ) || (is_err(
              e.addr
          )))) begin
        $fatal(1, "FAIL lsu: rob %0d %s %h completed without its fault", r.idx, e.kind.name(),
               e.addr);
      end
      if (is_mem(e.kind) && (e.kind != K_CBO) && is_misaligned(e.size, e.addr)) begin
        $fatal(1, "FAIL lsu: rob %0d misaligned %h completed without a fault", r.idx, e.addr);
      end
      if (trig_fires(e.kind, e.size, e.data)) begin
        $fatal(1, "FAIL lsu: rob %0d %s of %h completed without its data trigger", r.idx,
               e.kind.name(), e.data);
      end
      // Architectural effect and value check
      if ($test$plusargs("trace") && (e.kind != K_LOAD) && (e.kind != K_BRANCH)) begin
        $display("[%0d] commit rob %0d %s %h resv %0d %h", now, r.idx, e.op.name(), e.addr,
                 resv_valid, resv_line);
      end
      unique case (e.kind)
        K_LOAD, K_LR: begin
          xlen_t want = extend(arch_word(e.addr), e.addr, e.size, e.sgn);
          if (e.rd_valid && (!e.has_value || (e.value != want))) begin
            $fatal(1, "FAIL lsu: rob %0d load %h size %0d got %h expected %h", r.idx, e.addr,
                   e.size, e.value, want);
          end
          if (e.kind == K_LR) begin
            resv_valid = 1'b1;
            resv_line  = e.addr >> 6;
          end
          if (e.addr < TbMemBase) n_commit_dev++;
          n_commit_ld++;
        end
        K_STORE: begin
          drain_t d;
          logic [63:0] w = e.data << (8 * e.addr[2:0]);
          sinfo_chk       = 1'b1;
          sinfo_chk_rob   = r;
          sinfo_chk_vaddr = xlen_t'(e.addr);
          sinfo_chk_size  = e.size;
          sinfo_chk_data  = e.data;
          wr_arch(e.addr, w, mask_of(e.size, e.addr));
          if (resv_valid && (resv_line == (e.addr >> 6))) resv_valid = 1'b0;
          d.addr     = e.addr;
          d.wword    = w;
          d.mask     = mask_of(e.size, e.addr);
          d.uncached = (e.addr < TbMemBase);
          d.op       = OP_STORE;
          d.priv     = e.priv;
          // A device store was performed at the head already
          if (!d.uncached) begin
            drain_q.push_back(d);
          end
          if (e.addr < TbMemBase) n_commit_dev++;
          n_commit_st++;
        end
        K_AMO: begin
          logic [63:0] old = arch_word(e.addr);
          xlen_t want = extend(old, e.addr, e.size, 1'b1);
          if (e.rd_valid && (!e.has_value || (e.value != want))) begin
            $fatal(1, "FAIL lsu: rob %0d %s %h got %h expected %h", r.idx, e.op.name(), e.addr,
                   e.value, want);
          end
          wr_arch(e.addr, tb_amo_ref_pkg::amo_ref(
                  e.op, e.size, e.addr[2], old, e.data << (8 * e.addr[2:0])), mask_of(e.size, e.addr
                  ));
          // The trace shows the value the AMO wrote
          if (!is_err(e.addr)) begin
            sinfo_chk = 1'b1;
            sinfo_chk_rob = r;
            sinfo_chk_vaddr = xlen_t'(e.addr);
            sinfo_chk_size = e.size;
            sinfo_chk_data = tb_amo_ref_pkg::amo_ref(
                e.op, e.size, e.addr[2], old, e.data << (8 * e.addr[2:0])) >> (8 * e.addr[2:0]);
          end
          if (resv_valid && (resv_line == (e.addr >> 6))) resv_valid = 1'b0;
          n_commit_amo++;
        end
        K_PF: begin
          if (e.has_value) begin
            $fatal(1, "FAIL lsu: rob %0d prefetch %h wrote a register", r.idx, e.addr);
          end
          n_pf++;
        end
        K_CBO: begin
          drain_t d;
          d.addr     = e.addr;
          d.wword    = '0;
          d.mask     = 8'hff;
          d.uncached = 1'b0;
          d.op       = e.cbo_op;
          d.priv     = e.priv;
          drain_q.push_back(d);
          if (d.op != e.op) n_cbo_inv_fl++;
          // cbo.zero stores zeros to its block; every other operation leaves the values as
          // they are (the cache model's memory is the whole memory)
          if (e.op == OP_CBO_ZERO) begin
            for (int k = 0; k < 8; k++) begin
              wr_arch(((e.addr >> 6) << 6) + longint'(8 * k), '0, 8'hff);
            end
          end
          // The cache clears a reservation on a line it zeroes, flushes or invalidates
          if ((d.op != OP_CBO_CLEAN) && resv_valid && (resv_line == (e.addr >> 6))) begin
            resv_valid = 1'b0;
          end
          // No store is shown in the commit trace
          sinfo_none     = 1'b1;
          sinfo_none_rob = r;
          n_cbo[(d.op==OP_CBO_CLEAN)?0 : (d.op==OP_CBO_FLUSH)?1 : (d.op==OP_CBO_INVAL)?2 : 3]++;
        end
        K_SC: begin
          bit ok = resv_valid && (resv_line == (e.addr >> 6));
          if (e.rd_valid && (!e.has_value || (e.value != (ok ? 64'd0 : 64'd1)))) begin
            $fatal(1, "FAIL lsu: rob %0d SC got %h expected %0d", r.idx, e.value, !ok);
          end
          if (ok) begin
            wr_arch(e.addr, e.data << (8 * e.addr[2:0]), mask_of(e.size, e.addr));
            n_sc_ok++;
            sinfo_chk       = 1'b1;
            sinfo_chk_rob   = r;
            sinfo_chk_vaddr = xlen_t'(e.addr);
            sinfo_chk_size  = e.size;
            sinfo_chk_data  = e.data;
          end else begin
            sinfo_none     = 1'b1;
            sinfo_none_rob = r;
          end
          resv_valid = 1'b0;
          n_commit_amo++;
        end
        default: ;
      endcase
      commit.valid[ncommit]    <= 1'b1;
      commit.is_load[ncommit]  <= uses_lq(e.kind);
      commit.is_store[ncommit] <= uses_sq(e.kind);
      ncommit++;
      r = rob_inc(r);
    end
    for (int k = 0; k < ncommit; k++) begin
      head_id = rob_inc(head_id);
      count--;
    end
    if (nst > 1) begin
      // The trace shows the oldest store only
      n_multi_st++;
      sinfo_chk  = 1'b0;
      sinfo_none = 1'b0;
    end
    if (trapping && !rob[head_id.idx].refetch) begin
      n_traps++;
    end
    if (trapping) begin
      // A trap clears the LR reservation; the program may resume with an SC to the LR's
      // address (a handler returning between LR and SC)
      if (resv_valid && ($urandom_range(1) != 0)) begin
        lr_pending = 1'b1;
        lr_gap     = 0;
        lr_addr    = resv_line << 6;
      end
      resv_valid = 1'b0;
      head_id = tail_id;
      count = 0;
      // With nothing in flight the privilege and the envcfg controls may change
      if ($urandom_range(3) == 0) begin
        priv_e privs[3] = '{PRIV_M, PRIV_S, PRIV_U};
        cur_priv = privs[$urandom_range(2)];
        cur_menvcfg = 64'($urandom_range(15) << 4);
        cur_senvcfg = 64'($urandom_range(15) << 4);
        // 10 is a reserved CBIE value that the CSR file never holds
        if (cur_menvcfg[5:4] == 2'b10) cur_menvcfg[5:4] = 2'b11;
        if (cur_senvcfg[5:4] == 2'b10) cur_senvcfg[5:4] = 2'b01;
      end
    end
    flush.flush_all <= trapping;
    if (trapping) begin
      pend_free = pend_free | rn_busy;
    end
    // The head after this cycle's retirements, from the same flops as the retirements
    commit.head_id    <= head_id;
    commit.head_valid <= (count > 0);
    // A FENCE.I commits now and then (the pulse follows its flush); one at a time
    ctrl.fence_i <= 1'b0;
    if (!trapping && !fence_pending && ($urandom_range(999) < 2)) begin
      ctrl.fence_i <= 1'b1;
      fence_pending = 1'b1;
      fence_older   = drain_q.size();
    end

    // Branch resolution: the oldest ready mispredicted branch kills what follows it
    kmask = '0;
    rmask = '0;
    if (!trapping) begin
      r = head_id;
      while (r != tail_id) begin
        if ((rob[r.idx].kind == K_BRANCH) && !rob[r.idx].done &&
          (rob[r.idx].ready_at <= int'(now))) begin
          rob[r.idx].done = 1'b1;
          if (rob[r.idx].mispredict) begin
            kmask[rob[r.idx].ckpt] = 1'b1;
            if (!killing) begin
              killing = 1'b1;
              kill_id = r;
            end
          end else if (!killing) begin
            rmask[rob[r.idx].ckpt] = 1'b1;
          end
        end
        r = rob_inc(r);
      end
    end
    flush.br_kill      <= killing;
    flush.br_rob_id    <= kill_id;
    flush.kill_mask    <= kmask;
    flush.resolve_mask <= rmask;
    pend_resolve = rmask;
    pend_free    = pend_free | rmask | kmask;
    killed_mem.delete();
    if (killing) begin
      // Memory instructions the kill removes, some issued in this very cycle
      r = rob_inc(kill_id);
      while (r != tail_id) begin
        if (is_mem(rob[r.idx].kind) && !rob[r.idx].issued) killed_mem.push_back(int'(r.idx));
        r = rob_inc(r);
      end
      kill_younger(kill_id);
      n_kills++;
    end

    // --- issue to the pipes (select was in the previous cycle: honour its port_block)
    agu.valid <= '0;
    for (int p = 0; p < 2; p++) begin
      int cand[$];
      cand.delete();
      if (agu.port_block[p]) begin
        continue;
      end
      r = head_id;
      while (r != tail_id) begin
        ins_t e = rob[r.idx];
        if (is_mem(
                e.kind
            ) && !e.issued && (e.ready_at <= int'(now)) && ((p == 0) || uses_lq(
                e.kind
            ))) begin
          cand.push_back(int'(r.idx));
        end
        r = rob_inc(r);
      end
      // An instruction killed in this cycle may still leave register read now
      if ((killed_mem.size() > 0) && ($urandom_range(99) < 50)) begin
        int        k = killed_mem[$urandom_range(killed_mem.size()-1)];
        ins_t      e = rob[k];
        exec_uop_t u = '0;
        if ((p == 0) || uses_lq(e.kind)) begin
          u.fu         = uses_lq(e.kind) ? FU_LD : FU_ST;
          u.op         = e.op;
          u.mem_size   = e.size;
          u.mem_signed = e.sgn;
          u.imm        = e.imm;
          u.rd_valid   = e.rd_valid && (e.kind != K_STORE);
          u.rd_preg    = preg_t'(k);
          u.rob_id.idx = RobIdxWidth'(k);
          u.lq_idx     = e.lq_idx;
          u.sq_idx     = e.sq_idx;
          u.br_mask    = e.bmask;
          agu.valid[p]    <= 1'b1;
          agu.uop[p]      <= u;
          agu.rs1_data[p] <= xlen_t'(e.addr) - sext32(e.imm);
          agu.rs2_data[p] <= e.data;
          if (p == 0) begin
            agu.st_addr <= 1'b1;
            agu.st_data <= 1'b1;
          end
          if (uses_lq(e.kind)) n_kill_in++;
          continue;
        end
      end
      if ((cand.size() > 0) && ($urandom_range(99) < 70)) begin
        int              c = cand[$urandom_range(cand.size()-1)];
        ins_t            e = rob[c];
        exec_uop_t       u = '0;
        bit        [1:0] parts = 2'b11;
        // A plain store issues its address and data parts together or apart, in either
        // order, as the scheduler does when one operand is ready before the other.
        if ((e.kind == K_STORE) && (e.op == OP_STORE)) begin
          if (e.st_parts == 2'b00) begin
            unique case ($urandom_range(
                3
            ))
              0: parts = 2'b01;
              1: parts = 2'b10;
              default: parts = 2'b11;
            endcase
          end else begin
            parts = ~e.st_parts;
          end
          if (parts != 2'b11) n_split_parts++;
        end
        u.fu          = uses_lq(e.kind) ? FU_LD : FU_ST;
        u.op          = e.op;
        u.mem_size    = e.size;
        u.mem_signed  = e.sgn;
        u.imm         = e.imm;
        u.rd_valid    = e.rd_valid && (e.kind != K_STORE);
        u.rd_preg     = preg_t'(c);
        u.rob_id.idx  = RobIdxWidth'(c);
        u.rob_id.wrap = (RobIdxWidth'(c) < head_id.idx) ? !head_id.wrap : head_id.wrap;
        u.lq_idx      = e.lq_idx;
        u.sq_idx      = e.sq_idx;
        // The unit takes the mask from the queue entry; the micro-op's copy is at times stale
        u.br_mask     = ($urandom_range(3) == 0) ? br_mask_t'($urandom) : e.bmask;
        agu.valid[p]    <= 1'b1;
        agu.uop[p]      <= u;
        agu.rs1_data[p] <= xlen_t'(e.addr) - sext32(e.imm);
        agu.rs2_data[p] <= e.data;
        if (p == 0) begin
          agu.st_addr <= parts[0];
          agu.st_data <= parts[1];
        end
        rob[c].st_parts = e.st_parts | parts;
        rob[c].issued = (e.kind != K_STORE) || (e.op != OP_STORE) || (rob[c].st_parts == 2'b11);
        agu_cycle[c] = int'(now);
      end
    end

  endtask

  // ---------------------------------------------------------------------------------------
  // Main cycle loop: observe the outputs of the previous cycle, then drive this cycle
  // ---------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      head_id     = '0;
      tail_id     = '0;
      count       = 0;
      now         = 0;
      resv_valid  = 1'b0;
      lr_pending  = 1'b0;
      exp_wb      = '{1'b0, 1'b0};
      // Broadcasts before the reset have no cancel after it
      spec_hist_v = '0;
      sinfo_chk   = 1'b0;
      sinfo_none  = 1'b0;
      agu.valid    <= '0;
      agu.st_addr  <= 1'b1;
      agu.st_data  <= 1'b1;
      commit.valid <= '0;
      commit.head_valid <= 1'b0;
      flush.br_kill   <= 1'b0;
      flush.flush_all <= 1'b0;
      flush.kill_mask    <= '0;
      flush.resolve_mask <= '0;
      rn_busy      = '0;
      pend_free    = '0;
      pend_resolve = '0;
      cur_priv     = PRIV_M;
      cur_menvcfg  = '0;
      cur_senvcfg  = '0;
      // A reset loses the committed stores not yet in the cache
      arch_mem     = cache_mem;
      drain_q.delete();
      fence_pending = 1'b0;
      ctrl.fence_i <= 1'b0;
    end else begin
      step();
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned t;
    void'($urandom(Seed));
    n_commit_ld   = 0;
    n_commit_st   = 0;
    n_commit_amo  = 0;
    n_commit_dev  = 0;
    n_sc_ok       = 0;
    n_traps       = 0;
    n_kills       = 0;
    n_stlf        = 0;
    n_spec_hit    = 0;
    n_spec_cancel = 0;
    n_refetch     = 0;
    n_viol_ev     = 0;
    n_ss_wait     = 0;
    n_refill_err  = 0;
    n_split_parts = 0;
    n_trig        = 0;
    n_trig_fault  = 0;
    n_cbo         = '{0, 0, 0, 0};
    n_cbo_ill     = 0;
    n_cbo_inv_fl  = 0;
    n_pf          = 0;
    n_kill_in     = 0;
    n_kill_stage  = '{0, 0, 0, 0};
    n_res_alloc   = 0;
    n_res_entry   = 0;
    n_multi_st    = 0;
    spec_hist_v   = '0;
    n_fence       = 0;
    min_lat       = 1000;
    rst           = 1'b1;
    enable        = 1'b0;
    repeat (5) @(posedge clk);
    rst    <= 1'b0;
    enable <= 1'b1;
    // Reset under traffic half way through the run
    repeat (RunCycles / 2) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (RunCycles / 2) @(posedge clk);
    enable <= 1'b0;
    t = 0;
    while ((count != 0) || (drain_q.size() != 0) ||
           (alloc.lq_free != (LqIdxWidth + 1)'(LqEntries)) ||
           (alloc.sq_free != (SqIdxWidth + 1)'(SqEntries))) begin
      @(posedge clk);
      t++;
      if (t > 20000) begin
        $display("head %0d kind %s op %s addr %h issued %0d done %0d lq %0d sq %0d", head_id.idx,
                 rob[head_id.idx].kind.name(), rob[head_id.idx].op.name(), rob[head_id.idx].addr,
                 rob[head_id.idx].issued, rob[head_id.idx].done, rob[head_id.idx].lq_idx,
                 rob[head_id.idx].sq_idx);
        $display("lq states %h head %0d block %b now %0d ready %0d", dut.u_lq.state_q,
                 dut.u_lq.head_q, agu.port_block, now, rob[head_id.idx].ready_at);
        $display("sq valid %b addr %b cmt %b perf %b tlbw %b head %0d cmt %0d hfsm %0d",
                 dut.u_sq.valid_q, dut.u_sq.addr_valid_q, dut.u_sq.committed_q,
                 dut.u_sq.performed_q, dut.u_sq.tlb_wait_q, dut.u_sq.head_q, dut.u_sq.cmt_q,
                 dut.u_head.state_q);
        $fatal(1, "FAIL lsu: did not drain (rob %0d, stores %0d, lq free %0d, sq free %0d)", count,
               drain_q.size(), alloc.lq_free, alloc.sq_free);
      end
    end
    repeat (10) @(posedge clk);
    foreach (arch_mem[a]) begin
      if (rd_cache(a) != arch_mem[a]) begin
        $fatal(1, "FAIL lsu: memory at %h is %h, expected %h", a, rd_cache(a), arch_mem[a]);
      end
    end
    $display("lsu: loads %0d stores %0d amo/lr/sc %0d (sc ok %0d) device %0d traps %0d kills %0d",
             n_commit_ld, n_commit_st, n_commit_amo, n_sc_ok, n_commit_dev, n_traps, n_kills);
    $display("lsu: forwarded %0d, dtlb misses %0d, cache misses %0d, agu-to-wakeup %0d cycles",
             n_stlf, tlb_misses, dc_misses, min_lat);
    $display("lsu: FENCE.I cleans %0d, speculative wakeups confirmed %0d, cancelled %0d", n_fence,
             n_spec_hit, n_spec_cancel);
    $display("lsu: ordering violations %0d (event %0d), store-set waits %0d, failed refills %0d",
             n_refetch, n_viol_ev, n_ss_wait, n_refill_err);
    $display(
        "lsu: store address or data parts issued alone %0d, data triggers %0d (%0d on a fault)",
        n_split_parts, n_trig, n_trig_fault);
    $display("lsu: cache-block operations clean %0d flush %0d (inval as flush %0d) inval %0d",
             n_cbo[0], n_cbo[1], n_cbo_inv_fl, n_cbo[2]);
    $display("lsu: cbo.zero %0d, cache-block operations illegal %0d, prefetch hints %0d", n_cbo[3],
             n_cbo_ill, n_pf);
    $display("lsu: loads killed at entry %0d, in X %0d W %0d R %0d WB %0d; resolved bits held by",
             n_kill_in, n_kill_stage[0], n_kill_stage[1], n_kill_stage[2], n_kill_stage[3]);
    $display("lsu: allocations %0d, queue entries %0d; cycles retiring several stores %0d",
             n_res_alloc, n_res_entry, n_multi_st);
    if ((n_kill_in == 0) || (n_kill_stage[0] == 0) || (n_kill_stage[1] == 0) ||
        (n_kill_stage[2] == 0) || (n_kill_stage[3] == 0) || (n_res_alloc == 0) ||
        (n_res_entry == 0) || (n_multi_st == 0)) begin
      $fatal(1, "FAIL lsu: a branch-mask or commit case was not exercised (counts above)");
    end
    if ((n_stlf == 0) || (n_sc_ok == 0) || (n_commit_dev == 0) || (n_traps == 0) ||
        (n_kills == 0) || (n_commit_amo == 0) || (tlb_misses == 0) || (n_fence == 0) ||
        (n_spec_hit == 0) || (n_spec_cancel == 0) || (n_refetch == 0) || (n_ss_wait == 0) ||
        (n_refill_err == 0) || (n_split_parts == 0) || (n_trig == 0) || (n_cbo[0] == 0) ||
        (n_cbo[1] == 0) || (n_cbo[2] == 0) || (n_cbo[3] == 0) || (n_cbo_ill == 0) ||
        (n_cbo_inv_fl == 0) || (n_pf == 0)) begin
      $fatal(1, "FAIL lsu: a feature was not exercised (counts above)");
    end
    if (n_viol_ev != n_refetch) begin
      $fatal(1, "FAIL lsu: %0d violation events for %0d refetch reports", n_viol_ev, n_refetch);
    end
    if (min_lat != 3) begin
      $fatal(1, "FAIL lsu: hit wakeup %0d cycles after register read, specified 3", min_lat);
    end
    $display("PASS lsu LQ %0d SQ %0d: %0d cycles, every load value and drained store checked",
             LqEntries, SqEntries, RunCycles);
    $finish;
  end

  initial begin
    #(longint'(Watchdog) * 10);
    $fatal(1, "FAIL lsu: watchdog after %0d cycles", Watchdog);
  end

endmodule
