// Unit test of wh_rob with wh_hpm. Part 1, random: groups allocated against backpressure,
// completed out of order on random ports, random branch kills with the branch unit's
// direction; the bench checks in-order retirement of completed instructions only, at most one
// store a cycle, the commit fields, the tail repair after a kill and the trace (the direction
// of every retired conditional branch, in any slot). Part 2, directed, with expected values
// written from the privileged architecture: exceptions in either half of a pair, fetch faults
// on either half, an interrupt between a pair's head and tail, CSR read/write/illegal cases,
// trap entry to M and S (delegation), MRET/SRET, vectored mtvec, WFI, FENCE.I, refetch,
// counter enables and an hpm counter. Part 3, directed ordering cases: a WFI woken by an
// interrupt in M and in S, SFENCE.VMA in its four forms, a refetch request for a completed
// load, CSR writes with and without side effects, FENCE. Part 4: debug mode
// (tb_rob_debug.svh). Part 5: triggers, the debug module interface, stoptime
// (tb_rob_trig.svh).
module tb_rob;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 400;  // cycles a directed step may wait
  localparam int unsigned DW = DecodeWidth;
  localparam int unsigned CW = CommitWidth;
  localparam xlen_t Mtvec = 64'h8000_1000;
  localparam xlen_t Stvec = 64'h8000_2000;

  logic clk;
  logic rst;

  wh_rob_alloc_if al ();
  wh_complete_if #(.N(4)) xc ();
  wh_complete_if #(.N(3)) lc ();
  wh_commit_if cm ();
  wh_flush_if fl ();
  wh_redirect_if rdr ();
  wh_redirect_if brd ();
  wh_csr_if csr ();
  wh_ctrl_if ctrl ();
  wh_hpm_if hpm ();
  wh_sys_if sys ();
  wh_dbg_if dbg ();
  trig_set_t trig_cfg;
  wh_trace_if tr ();
  wh_prf_read_if #(.N(2)) prf ();
  wh_store_info_if st ();
  wh_perf_if pf ();
  wh_dc_clean_if clean ();
  wh_bus_err_if berr ();

  wh_rob dut (
      .clk_i          (clk),
      .rst_i          (rst),
      .alloc_i        (al),
      .exec_complete_i(xc),
      .lsu_complete_i (lc),
      .commit_o       (cm),
      .flush_o        (fl),
      .redirect_o     (rdr),
      .br_redirect_i  (brd),
      .csr_i          (csr),
      .ctrl_o         (ctrl),
      .hpm_o          (hpm),
      .sys_i          (sys),
      .trace_o        (tr),
      .prf_o          (prf),
      .store_i        (st),
      .clean_i        (clean),
      .bus_err_i      (berr),
      .perf_o         (pf),
      .dbg_i          (dbg),
      .trig_o         (trig_cfg)
  );

  wh_hpm i_hpm (
      .clk_i   (clk),
      .rst_i   (rst),
      .csr_i   (hpm),
      .events_i(pf.inc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Register file seen by the SFENCE.VMA operand reads: value of p is p * 3.
  always_comb begin
    for (int k = 0; k < 2; k++) prf.data[k] = 64'(prf.addr[k]) * 64'd3;
  end

  // ------------------------------------------------------------------------------------
  // Model of allocated instructions
  // ------------------------------------------------------------------------------------
  typedef struct {
    rob_id_t    id;
    rob_alloc_t e;
    logic       completed;
    logic       taken;      // branch direction: the prediction, or the kill's direction
  } minst_t;

  minst_t      q            [$];
  int unsigned errors;
  int unsigned cycle;
  int unsigned n_retired;
  int unsigned n_kills;
  int unsigned n_checks;
  int unsigned n_resets;
  xlen_t       pc_next;
  rob_id_t     retired_ids  [$];
  xlen_t       flush_pc     [$];
  int unsigned step_start;
  int unsigned clk_count;

  // The cycle of the last counter write the CSR file applied.
  int unsigned hpm_wr_cycle;
  always @(negedge clk) begin
    if (hpm.wr_valid && (hpm.wr_addr[11:5] == CSR_MCYCLE[11:5])) hpm_wr_cycle = clk_count;
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void expect_eq(string what, xlen_t got, xlen_t want);
    n_checks++;
    if (got !== want) fail($sformatf("%s = %h, expected %h", what, got, want));
  endfunction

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

  function automatic rob_alloc_t mk(fu_e fu, op_e op);
    rob_alloc_t e;
    e          = '0;
    e.pc       = pc_next;
    e.instr    = 32'h0000_0013;
    e.fu       = fu;
    e.op       = op;
    e.is_load  = (fu == FU_LD);
    e.is_store = (fu == FU_ST);
    e.has_ckpt = (fu == FU_BRU);
    pc_next    = pc_next + 64'd4;
    return e;
  endfunction

  // ------------------------------------------------------------------------------------
  // Drivers (inputs change 1 time unit after the rising edge)
  // ------------------------------------------------------------------------------------
  task automatic idle_inputs();
    al.valid     = '0;
    al.entry     = '0;
    xc.port      = '0;
    lc.port      = '0;
    fl.br_kill   = 1'b0;
    fl.br_rob_id = '0;
    fl.br_ckpt   = '0;
    brd.valid    = 1'b0;
    brd.pc       = '0;
    brd.ftq_idx  = '0;
    brd.taken    = 1'b0;
    brd.kind     = BR_NONE;
    csr.valid    = 1'b0;
    csr.op       = OP_CSRRW;
    csr.addr     = '0;
    csr.wdata    = '0;
    csr.write    = 1'b0;
    csr.rob_id   = '0;
    st.valid     = 1'b0;
    st.rob_id    = '0;
    st.vaddr     = '0;
    st.data      = '0;
    st.size      = MEM_D;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // Expected itype of each retired instruction, in order: 5 for a taken conditional branch,
  // 4 for a not-taken one, 0 otherwise (RISC-V Efficient Trace, instruction types).
  logic [3:0] itype_q[$];
  int unsigned n_taken_last;  // taken branches checked in the last retiring slot

  function automatic logic [3:0] want_itype(minst_t m);
    if (m.e.fu == FU_BRU && m.e.op inside {OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU})
      return m.taken ? 4'd5 : 4'd4;
    return 4'd0;
  endfunction

  // Monitor: retirements and flushes, checked against the model queue; the registered trace of
  // the previous cycle's retirements is checked first. The commit broadcast shows in cycle C+1
  // the retirements decided in C, whose first slot was the head that commit_o.head_id named in
  // C (the head at the end of C-1); a flush follows its last retirements in the same cycle.
  rob_id_t     bc_head_id;
  logic        bc_after_flush;  // the previous cycle broadcast a flush
  int unsigned n_flush_with_commit;  // flushes broadcast with retirements of their decision

  always @(negedge clk) begin
    if (rst) begin
      itype_q.delete();
      bc_head_id     = '0;
      bc_after_flush = 1'b0;
    end else begin
      int unsigned n_bc;
      logic        store_seen;
      rob_id_t     want_head;
      n_bc = 0;
      for (int k = 0; k < CW; k++) n_bc += int'(cm.valid[k]);
      // The head names the oldest instruction at the end of the previous cycle: the head of
      // the previous cycle after the retirements broadcast now.
      want_head = id_add(bc_head_id, n_bc);
      if (cm.head_id != want_head)
        fail($sformatf("head_id %0d, expected %0d", cm.head_id, want_head));
      // In the cycle a flush is broadcast the ROB is empty, so the next broadcast is empty.
      if (bc_after_flush && n_bc != 0) fail("retirement broadcast in the cycle after a flush");
      if (fl.flush_all && n_bc != 0) n_flush_with_commit++;
      bc_after_flush = fl.flush_all;
      if (tr.valid) begin
        for (int k = 0; k < CW; k++) begin
          if (tr.slot_valid[k]) begin
            if (itype_q.size() == 0) begin
              fail("trace slot without a retirement");
            end else begin
              logic [3:0] want;
              want = itype_q.pop_front();
              if (tr.slot_itype[k] != want)
                fail($sformatf("trace slot %0d itype %0d, expected %0d", k, tr.slot_itype[k], want
                     ));
              if (want == 4'd5 && (k == CW - 1 || !tr.slot_valid[k+1])) n_taken_last++;
            end
          end
        end
      end
      store_seen = 1'b0;
      for (int k = 0; k < CW; k++) begin
        if (cm.valid[k]) begin
          rob_id_t id;
          id = id_add(bc_head_id, k);
          if (k > 0 && !cm.valid[k-1]) fail("retirement slots not contiguous");
          if (q.size() == 0) begin
            fail("retirement with an empty model");
          end else begin
            minst_t m;
            m = q.pop_front();
            if (m.id != id) fail($sformatf("retired id %0d, expected %0d", id, m.id));
            itype_q.push_back(want_itype(m));
            if (!m.completed) fail($sformatf("id %0d retired before completion", id));
            if (cm.rd_valid[k] != m.e.rd_valid || cm.rd_preg[k] != m.e.rd_preg ||
                cm.old_preg[k] != m.e.old_preg || cm.is_store[k] != m.e.is_store ||
                cm.has_ckpt[k] != m.e.has_ckpt || cm.ckpt[k] != m.e.ckpt)
              fail($sformatf("commit fields of id %0d differ from its allocation", id));
          end
          if (cm.is_store[k] && store_seen) fail("two stores retired in one cycle");
          store_seen |= cm.is_store[k];
          retired_ids.push_back(id);
          n_retired++;
        end
      end
      if (fl.flush_all) begin
        flush_pc.push_back(rdr.pc);
        if (!rdr.valid) fail("flush without a redirect");
        q.delete();
      end
      bc_head_id = cm.head_id;
    end
  end

  // ------------------------------------------------------------------------------------
  // Part 1: random allocation, completion and kills
  // ------------------------------------------------------------------------------------
  task automatic random_phase();
    int unsigned c;
    for (c = 0; c < Cycles || q.size() != 0; c++) begin
      int unsigned n;
      int unsigned used_ports;
      int unsigned n_new;
      logic        do_kill;
      next_cycle();
      cycle++;
      if (c > Cycles + 2000) begin
        fail("random phase did not drain");
        break;
      end
      // Reset under traffic: allocation and completions keep coming while reset is held.
      if (c == Cycles / 2) begin
        rst = 1'b1;
        repeat (3) begin
          al.valid         = '1;
          al.entry         = '0;
          xc.port[0]       = '0;
          xc.port[0].valid = 1'b1;
          @(posedge clk);
          #1;
        end
        rst = 1'b0;
        idle_inputs();
        q.delete();
        n_resets++;
        if (al.tail_id != '0 || cm.head_valid) fail("ROB not empty after reset");
      end
      // Kill a random uncompleted branch now and then.
      do_kill = 1'b0;
      if (c < Cycles && $urandom_range(0, 29) == 0) begin
        foreach (q[i]) begin
          if (!do_kill && q[i].e.fu == FU_BRU && !q[i].completed && $urandom_range(0, 2) == 0) begin
            do_kill      = 1'b1;
            fl.br_kill   = 1'b1;
            fl.br_rob_id = q[i].id;
            fl.br_ckpt   = q[i].e.ckpt;
            brd.valid    = 1'b1;
            brd.taken    = 1'($urandom_range(0, 1));
            q[i].taken   = brd.taken;
          end
        end
      end
      // Allocate a group.
      n_new = 0;
      if (!do_kill && c < Cycles && al.ready && $urandom_range(0, 3) != 0) begin
        n = $urandom_range(1, DW);
        for (int j = 0; j < int'(n); j++) begin
          int unsigned k;
          fu_e         fu;
          k                    = $urandom_range(0, 9);
          fu                   = (k < 5) ? FU_ALU : (k < 7) ? FU_LD : (k < 9) ? FU_ST : FU_BRU;
          al.valid[j]          = 1'b1;
          al.entry[j]          = mk(fu, (fu == FU_BRU) ? OP_BEQ : OP_ADD);
          al.entry[j].rd_valid = (fu == FU_ALU || fu == FU_LD);
          al.entry[j].rd       = areg_t'($urandom_range(1, 31));
          al.entry[j].rd_preg  = preg_t'($urandom_range(1, PhysRegs - 1));
          al.entry[j].old_preg = preg_t'($urandom_range(1, PhysRegs - 1));
          al.entry[j].ckpt     = ckpt_t'($urandom_range(0, BranchCkpts - 1));
          al.entry[j].br_taken = (fu == FU_BRU) && ($urandom_range(0, 1) == 0);
          q.push_back('{id: id_add(al.tail_id, j), e: al.entry[j], completed: 1'b0,
                      taken: al.entry[j].br_taken});
          n_new++;
        end
      end
      // Complete random uncompleted instructions allocated before this cycle, one per port.
      used_ports = 0;
      foreach (q[i]) begin
        if (!q[i].completed && used_ports < 7 && $urandom_range(
                0, 3
            ) == 0 && i < q.size() - n_new && !(do_kill && rob_younger(
                q[i].id, fl.br_rob_id
            ))) begin
          complete_t r;
          r        = '0;
          r.valid  = 1'b1;
          r.rob_id = q[i].id;
          if (used_ports < 4) xc.port[used_ports] = r;
          else lc.port[used_ports-4] = r;
          q[i].completed = 1'b1;
          used_ports++;
        end
      end
      if (do_kill) begin
        rob_id_t expect_tail;
        expect_tail = id_add(fl.br_rob_id, 1);
        while (q.size() != 0 && rob_younger(q[$].id, fl.br_rob_id)) void'(q.pop_back());
        // The allocation of this cycle was dropped; the tail moves after the branch.
        @(posedge clk);
        #1;
        if (al.tail_id != expect_tail) fail("tail not repaired after a branch kill");
        idle_inputs();
        n_kills++;
      end
      if (fl.flush_all) fail("flush in the random phase");
    end
  endtask

  // ------------------------------------------------------------------------------------
  // Part 2 helpers
  // ------------------------------------------------------------------------------------
  // Allocates the entries in groups of at most DecodeWidth, one group a cycle.
  task automatic alloc(rob_alloc_t e[$], output rob_id_t ids[$]);
    ids.delete();
    for (int g = 0; g < e.size(); g += DW) begin
      int unsigned w;
      w = 0;
      // Like rename, nothing is allocated in the cycle of a flush broadcast.
      while (!al.ready || fl.flush_all) begin
        next_cycle();
        if (++w > Watchdog) begin
          fail("ROB never ready");
          return;
        end
      end
      for (int j = g; j < e.size() && j < g + int'(DW); j++) begin
        al.valid[j-g] = 1'b1;
        al.entry[j-g] = e[j];
        ids.push_back(id_add(al.tail_id, j - g));
        q.push_back('{id: ids[j], e: e[j], completed: (e[j].fu == FU_SYS) || e[j].exc_valid,
                    taken: e[j].br_taken});
      end
      next_cycle();
    end
  endtask

  task automatic complete(rob_id_t id, logic exc, exc_cause_e cause, xlen_t tval, logic refetch);
    complete_t r;
    r           = '0;
    r.valid     = 1'b1;
    r.rob_id    = id;
    r.exc_valid = exc;
    r.exc_cause = cause;
    r.exc_tval  = tval;
    r.refetch   = refetch;
    xc.port[0]  = r;
    foreach (q[i]) if (q[i].id == id) q[i].completed = 1'b1;
    next_cycle();
  endtask

  // Waits until the ROB is empty or has flushed; returns the redirect of a flush.
  task automatic settle(output logic flushed, output xlen_t pc);
    int unsigned w;
    int unsigned nflush;
    nflush  = flush_pc.size();
    flushed = 1'b0;
    pc      = '0;
    // The flush is broadcast the cycle after the decision, when the ROB is already empty; the
    // trace shows a decision one cycle after its broadcast, so settling ends a cycle later.
    for (w = 0; w < Watchdog; w++) begin
      if (flush_pc.size() != nflush || fl.flush_all) begin
        flushed = 1'b1;
        pc      = fl.flush_all ? rdr.pc : flush_pc[$];
        next_cycle();
        next_cycle();
        return;
      end
      if (q.size() == 0 && !cm.head_valid) begin
        next_cycle();
        return;
      end
      next_cycle();
    end
    fail("settle timed out");
  endtask

  // Combinational read of a CSR (no instruction): the value is in rv.
  xlen_t rv;
  task automatic rd(csr_addr_t a);
    csr.addr = a;
    #1;
    rv = csr.rdata;
  endtask

  // One CSR instruction through the ROB: allocated alone, read at execute, completed,
  // written at commit. Reports the read value, the legality and whether it trapped.
  task automatic csr_instr(csr_addr_t a, op_e op, xlen_t wdata, logic write, output xlen_t rdata,
                           output logic illegal, output logic trapped, output xlen_t redirect);
    rob_alloc_t e[$];
    rob_id_t    ids[$];
    logic [2:0] f3;
    f3 = (op == OP_CSRRW) ? 3'b001 : (op == OP_CSRRS) ? 3'b010 : 3'b011;
    e.push_back(mk(FU_CSR, op));
    e[0].instr     = {a, 5'd1, f3, 5'd2, 7'b1110011};
    e[0].rd_valid  = 1'b1;
    e[0].rd        = 5'd2;
    e[0].rd_preg   = preg_t'(40);
    e[0].serialize = write && side_effect_csr(a);
    alloc(e, ids);
    csr.valid  = 1'b1;
    csr.op     = op;
    csr.addr   = a;
    csr.wdata  = wdata;
    csr.write  = write;
    csr.rob_id = ids[0];
    #1;
    rdata   = csr.rdata;
    illegal = csr.illegal;
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(trapped, redirect);
    if (trapped && !illegal) trapped = 1'b1;
  endtask

  task automatic csr_write(csr_addr_t a, xlen_t v);
    xlen_t r;
    logic  ill;
    logic  tr_;
    xlen_t pc;
    csr_instr(a, OP_CSRRW, v, 1'b1, r, ill, tr_, pc);
    if (ill) fail($sformatf("write of CSR %h illegal", a));
  endtask

  // A system instruction alone; returns whether it flushed and where to.
  task automatic sys_instr(op_e op, output logic flushed, output xlen_t pc, output xlen_t at);
    rob_alloc_t e[$];
    rob_id_t    ids[$];
    e.push_back(mk(FU_SYS, op));
    at = e[0].pc;
    alloc(e, ids);
    settle(flushed, pc);
  endtask

  task automatic go_priv(priv_e p);
    logic  f;
    xlen_t pc;
    xlen_t at;
    xlen_t ms;
    rd(CSR_MSTATUS);
    ms = rv;
    csr_write(CSR_MSTATUS, {ms[63:13], 2'(p), ms[10:0]});
    csr_write(CSR_MEPC, 64'h8000_4000);
    sys_instr(OP_MRET, f, pc, at);
    expect_eq("MRET target", pc, 64'h8000_4000);
    expect_eq("privilege after MRET", 64'(ctrl.priv), 64'(p));
  endtask

  // ------------------------------------------------------------------------------------
  // Part 2: directed cases
  // ------------------------------------------------------------------------------------
  task automatic directed_phase();
    rob_alloc_t  e   [$];
    rob_id_t     ids [$];
    logic        f;
    xlen_t       pc;
    xlen_t       at;
    xlen_t       r;
    logic        ill;
    logic        trp;
    xlen_t       ms;
    xlen_t       cyc;
    int unsigned nf;

    csr_write(CSR_MTVEC, Mtvec);
    csr_write(CSR_STVEC, Stvec);
    rd(CSR_MTVEC);
    expect_eq("mtvec", rv, Mtvec);
    rd(CSR_MISA);
    expect_eq("misa", rv, 64'h8000_0000_0014_1105);
    rd(CSR_MSTATUS);
    expect_eq("mstatus reset (UXL, SXL)", rv, 64'h0000_000A_0000_0000);

    // Exception on the fourth of five loads: three retire, the fourth traps.
    e.delete();
    for (int j = 0; j < 5; j++) e.push_back(mk(FU_LD, OP_LOAD));
    for (int j = 0; j < 5; j += DW) begin
      rob_alloc_t g[$];
      rob_id_t    gi[$];
      for (int k = j; k < j + int'(DW) && k < 5; k++) g.push_back(e[k]);
      alloc(g, gi);
      foreach (gi[k]) ids.push_back(gi[k]);
    end
    for (int j = 4; j >= 0; j--) complete(ids[j], j == 3, EXC_LOAD_PAGE_FAULT, 64'hdead_beef, 1'b0);
    settle(f, pc);
    expect_eq("load fault flushes", 64'(f), 1);
    expect_eq("load fault target", pc, Mtvec);
    rd(CSR_MEPC);
    expect_eq("mepc", rv, e[3].pc);
    rd(CSR_MCAUSE);
    expect_eq("mcause", rv, 64'd13);
    rd(CSR_MTVAL);
    expect_eq("mtval", rv, 64'hdead_beef);
    expect_eq("retired before the fault", 64'(retired_ids.size() >= 3), 1);
    ids.delete();

    // Pair, exception on the tail after the head completed: head retires, tail traps.
    e.delete();
    e.push_back(mk(FU_ALU, OP_ADD));
    e.push_back(mk(FU_ST, OP_STORE));
    e[0].mop_head = 1'b1;
    e[1].mop_tail = 1'b1;
    alloc(e, ids);
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    complete(ids[1], 1'b1, EXC_STORE_PAGE_FAULT, 64'h1234, 1'b0);
    settle(f, pc);
    expect_eq("tail fault: head retired", 64'(retired_ids[$] == ids[0]), 1);
    rd(CSR_MEPC);
    expect_eq("tail fault: mepc", rv, e[1].pc);
    rd(CSR_MCAUSE);
    expect_eq("tail fault: mcause", rv, 64'd15);

    // Pair, exception on the head: nothing retires.
    e.delete();
    e.push_back(mk(FU_ALU, OP_ADD));
    e.push_back(mk(FU_BRU, OP_BEQ));
    e[0].mop_head  = 1'b1;
    e[1].mop_tail  = 1'b1;
    e[0].exc_valid = 1'b1;
    e[0].exc_cause = EXC_ILLEGAL_INSTR;
    e[0].instr     = 32'hffff_ffff;
    alloc(e, ids);
    settle(f, pc);
    rd(CSR_MEPC);
    expect_eq("head fault: mepc", rv, e[0].pc);
    rd(CSR_MTVAL);
    expect_eq("head fault: mtval is the encoding", rv, 64'hffff_ffff);
    expect_eq("head fault: nothing retired", 64'(retired_ids[$] != ids[0]), 1);

    // Fetch faults (privileged specification, "Machine Trap Value Register"): mtval is the
    // instruction's address, or the address of its second half when only that half faulted.
    for (int upper = 0; upper < 2; upper++) begin
      for (int c = 0; c < 2; c++) begin
        e.delete();
        e.push_back(mk(FU_SYS, OP_FENCE));
        e[0].exc_valid = 1'b1;
        e[0].exc_cause = (c == 0) ? EXC_INSTR_PAGE_FAULT : EXC_INSTR_ACCESS;
        e[0].exc_upper = 1'(upper);
        e[0].instr     = 32'h0000_0000;
        alloc(e, ids);
        settle(f, pc);
        expect_eq("fetch fault target", pc, Mtvec);
        rd(CSR_MEPC);
        expect_eq("fetch fault: mepc", rv, e[0].pc);
        rd(CSR_MCAUSE);
        expect_eq("fetch fault: mcause", rv, (c == 0) ? 64'd12 : 64'd1);
        rd(CSR_MTVAL);
        expect_eq(upper ? "fetch fault on the second half: mtval" : "fetch fault: mtval", rv,
                  e[0].pc + (upper ? 64'd2 : 64'd0));
      end
    end

    // Interrupt between the retirement of a pair's head and its tail.
    csr_write(CSR_MIE, 64'h80);
    rd(CSR_MSTATUS);
    ms = rv;
    csr_write(CSR_MSTATUS, ms | 64'h8);
    e.delete();
    e.push_back(mk(FU_ALU, OP_ADD));
    e.push_back(mk(FU_ALU, OP_ADD));
    e[0].mop_head = 1'b1;
    e[1].mop_tail = 1'b1;
    alloc(e, ids);
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    next_cycle();
    next_cycle();  // the retirement is broadcast the cycle after the decision
    expect_eq("pair head retired alone", 64'(retired_ids[$] == ids[0]), 1);
    sys.irq_m_timer = 1'b1;
    settle(f, pc);
    expect_eq("interrupt taken", 64'(f), 1);
    expect_eq("interrupt target (direct)", pc, Mtvec);
    rd(CSR_MEPC);
    expect_eq("interrupt mepc is the tail", rv, e[1].pc);
    rd(CSR_MCAUSE);
    expect_eq("interrupt mcause", rv, 64'h8000_0000_0000_0007);
    rd(CSR_MSTATUS);
    ms = rv;
    expect_eq("MIE cleared, MPIE set", ms & 64'h88, 64'h80);
    expect_eq("MPP = M", (ms >> 11) & 64'h3, 64'h3);

    // An interrupt waits for a memory access at the head to complete.
    rd(CSR_MSTATUS);
    csr_write(CSR_MSTATUS, rv | 64'h8);
    e.delete();
    e.push_back(mk(FU_LD, OP_LOAD));
    e.push_back(mk(FU_ALU, OP_ADD));
    alloc(e, ids);
    nf = flush_pc.size();
    sys.irq_m_timer = 1'b1;
    repeat (5) next_cycle();
    expect_eq("interrupt waits for the load at the head", 64'(flush_pc.size() == nf), 1);
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(f, pc);
    expect_eq("load retired before the interrupt", 64'(retired_ids[$] == ids[0]), 1);
    expect_eq("interrupt after the load", pc, Mtvec);
    rd(CSR_MEPC);
    expect_eq("interrupt mepc after the load", rv, e[1].pc);

    // Illegal access reported by the execution unit: mtval is the encoding.
    e.delete();
    e.push_back(mk(FU_CSR, OP_CSRRW));
    e[0].instr = 32'hc010_1073;
    alloc(e, ids);
    complete(ids[0], 1'b1, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(f, pc);
    rd(CSR_MTVAL);
    expect_eq("reported illegal: mtval", rv, 64'hc010_1073);

    // WFI with the timer pending but MIE clear: retires, no interrupt.
    sys_instr(OP_WFI, f, pc, at);
    expect_eq("WFI with a pending interrupt retires without flush", 64'(f), 0);
    sys.irq_m_timer = 1'b0;
    repeat (4) next_cycle();  // the line passes a synchronizer
    // WFI waits while nothing is pending.
    e.delete();
    e.push_back(mk(FU_SYS, OP_WFI));
    alloc(e, ids);
    repeat (10) next_cycle();
    expect_eq("WFI sleeps", 64'(sys.wfi_sleep), 1);
    expect_eq("WFI not retired while sleeping", 64'(q.size()), 1);
    sys.irq_m_timer = 1'b1;
    settle(f, pc);
    expect_eq("WFI woken", 64'(q.size()), 0);
    sys.irq_m_timer = 1'b0;

    // Vectored mtvec: an interrupt goes to base + 4 * cause.
    csr_write(CSR_MTVEC, Mtvec | 64'h1);
    csr_write(CSR_MIE, 64'h800);
    rd(CSR_MSTATUS);
    ms = rv;
    csr_write(CSR_MSTATUS, ms | 64'h8);
    sys.irq_m_ext = 1'b1;
    e.delete();
    e.push_back(mk(FU_ALU, OP_ADD));
    alloc(e, ids);
    settle(f, pc);
    expect_eq("vectored interrupt target", pc, Mtvec + 64'd44);
    sys.irq_m_ext = 1'b0;
    csr_write(CSR_MTVEC, Mtvec);

    // CSR read/write, read-only write, privilege.
    csr_instr(CSR_MSCRATCH, OP_CSRRW, 64'h1111_2222_3333_4444, 1'b1, r, ill, trp, pc);
    expect_eq("csrrw is legal", 64'(ill), 0);
    expect_eq("csrrw of a scratch register retires without a flush", 64'(trp), 0);
    rd(CSR_MSCRATCH);
    expect_eq("mscratch written at commit", rv, 64'h1111_2222_3333_4444);
    csr_instr(CSR_MSCRATCH, OP_CSRRS, 64'h0f, 1'b1, r, ill, trp, pc);
    expect_eq("csrrs reads the old value", r, 64'h1111_2222_3333_4444);
    rd(CSR_MSCRATCH);
    expect_eq("csrrs sets bits", rv, 64'h1111_2222_3333_444f);
    csr_instr(CSR_MVENDORID, OP_CSRRW, 64'h5, 1'b1, r, ill, trp, pc);
    expect_eq("write to a read-only CSR is illegal", 64'(ill), 1);
    expect_eq("illegal CSR traps", pc, Mtvec);
    rd(CSR_MCAUSE);
    expect_eq("illegal CSR cause", rv, 64'd2);
    csr_instr(CSR_MVENDORID, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("read of a read-only CSR is legal", 64'(ill), 0);
    csr_instr(12'h7FF, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("unknown CSR is illegal", 64'(ill), 1);
    csr_instr(CSR_DCSR, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("dcsr outside debug mode is illegal", 64'(ill), 1);
    csr_instr(CSR_MWHCTL, OP_CSRRW, 64'h1, 1'b1, r, ill, trp, pc);
    expect_eq("MWHCTL grouping off", 64'(ctrl.grouping_off), 1);
    csr_write(CSR_MWHCTL, 64'h0);

    // Delegated ECALL from U to S, SRET back to U.
    csr_write(CSR_MEDELEG, 64'h100);
    go_priv(PRIV_U);
    csr_instr(CSR_CYCLE, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("cycle in U without mcounteren is illegal", 64'(ill), 1);
    expect_eq("privilege after the trap", 64'(ctrl.priv), 64'(PRIV_M));
    csr_write(CSR_MCOUNTEREN, 64'h7);
    csr_write(CSR_SCOUNTEREN, 64'h7);
    go_priv(PRIV_U);
    csr_instr(CSR_CYCLE, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("cycle in U with both enables is legal", 64'(ill), 0);
    expect_eq("cycle counts", 64'(r > 100), 1);
    csr_instr(CSR_MSTATUS, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("mstatus in U is illegal", 64'(ill), 1);
    go_priv(PRIV_U);
    sys_instr(OP_ECALL, f, pc, at);
    expect_eq("ECALL from U delegated to stvec", pc, Stvec);
    expect_eq("privilege S", 64'(ctrl.priv), 64'(PRIV_S));
    rd(CSR_SEPC);
    expect_eq("sepc", rv, at);
    rd(CSR_SCAUSE);
    expect_eq("scause", rv, 64'd8);
    rd(CSR_MSTATUS);
    ms = rv;
    expect_eq("SPP = U", (ms >> 8) & 64'h1, 64'h0);
    sys_instr(OP_SRET, f, pc, at);
    rd(CSR_SEPC);
    expect_eq("SRET target", pc, rv);
    expect_eq("privilege U after SRET", 64'(ctrl.priv), 64'(PRIV_U));
    // Back to M: ECALL from U (delegated) to S, ECALL from S to M.
    sys_instr(OP_ECALL, f, pc, at);
    sys_instr(OP_ECALL, f, pc, at);
    expect_eq("ECALL from S not delegated", pc, Mtvec);
    expect_eq("privilege M", 64'(ctrl.priv), 64'(PRIV_M));
    // ECALL from S with delegation off goes to M.
    csr_write(CSR_MEDELEG, 64'h0);
    go_priv(PRIV_S);
    sys_instr(OP_ECALL, f, pc, at);
    expect_eq("ECALL from S to mtvec", pc, Mtvec);
    rd(CSR_MCAUSE);
    expect_eq("mcause ECALL from S", rv, 64'd9);
    rd(CSR_MSTATUS);
    ms = rv;
    expect_eq("MPP = S", (ms >> 11) & 64'h3, 64'h1);
    // MRET in S-mode is illegal; SRET with TSR in S-mode is illegal.
    go_priv(PRIV_S);
    sys_instr(OP_MRET, f, pc, at);
    rd(CSR_MCAUSE);
    expect_eq("MRET in S traps", rv, 64'd2);
    rd(CSR_MEPC);
    expect_eq("MRET in S: mepc", rv, at);
    // Delegated supervisor timer interrupt taken in U to S.
    csr_write(CSR_MIDELEG, 64'h20);
    csr_write(CSR_MIE, 64'h20);
    csr_write(CSR_MIP, 64'h20);
    go_priv(PRIV_U);
    e.delete();
    e.push_back(mk(FU_ALU, OP_ADD));
    alloc(e, ids);
    settle(f, pc);
    expect_eq("S timer interrupt to stvec", pc, Stvec);
    rd(CSR_SCAUSE);
    expect_eq("scause S timer", rv, 64'h8000_0000_0000_0005);
    sys_instr(OP_ECALL, f, pc, at);
    expect_eq("ECALL from S to M", 64'(ctrl.priv), 64'(PRIV_M));
    csr_write(CSR_MIP, 64'h0);

    // FENCE.I: clean request, wait for the clean, then flush, restart after it, invalidation.
    nf = n_clean_done;
    sys_instr(OP_FENCE_I, f, pc, at);
    expect_eq("FENCE.I restarts at the next instruction", pc, at + 64'd4);
    expect_eq("FENCE.I restarts after its clean is done", 64'(n_clean_done), 64'(nf + 1));
    // A second FENCE.I right behind waits for the clean of the first one's retirement.
    sys_instr(OP_FENCE_I, f, pc, at);
    expect_eq("second FENCE.I restarts at the next instruction", pc, at + 64'd4);
    expect_eq("second FENCE.I waits for both cleans", 64'(n_clean_done), 64'(nf + 3));
    // FENCE: orders memory accesses only; it retires without a refetch or an invalidation.
    sys_instr(OP_FENCE, f, pc, at);
    expect_eq("FENCE retires without a flush", 64'(f), 0);

    // Refetch: flush, restart at the instruction itself, not retired.
    e.delete();
    e.push_back(mk(FU_LD, OP_LOAD));
    alloc(e, ids);
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b1);
    settle(f, pc);
    expect_eq("refetch target", pc, e[0].pc);
    expect_eq("refetch does not retire", 64'(retired_ids[$] != ids[0]), 1);

    // hpm counter 3 counts retirements.
    csr_write(CSR_MHPMEVENT3, 64'(EV_INSTRET));
    csr_write(CSR_MHPMCOUNTER3, 64'd0);
    cyc = 64'(n_retired);
    e.delete();
    for (int j = 0; j < int'(DW); j++) e.push_back(mk(FU_ALU, OP_ADD));
    alloc(e, ids);
    foreach (ids[j]) complete(ids[j], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(f, pc);
    rd(CSR_MHPMCOUNTER3);
    expect_eq("mhpmcounter3 counts the retirements", rv, 64'(n_retired) - cyc);
    rd(CSR_MHPMEVENT3);
    expect_eq("mhpmevent3 reads back", rv, 64'(EV_INSTRET));

    // Reads with pending increments (the performance monitor's page): a programmable
    // counter read in cycle R counts every event reported up to R-2, and a write of it in
    // cycle W replaces the events reported in W-1..W+1; mcycle read in R counts every cycle
    // up to R-1, and a write of it replaces the increment of W. So mhpmcounter3 counting
    // EV_CYCLES reads the value written plus R-W-3 (at least 0), and mcycle the value written
    // plus R-W-1.
    csr_write(CSR_MHPMEVENT3, 64'(EV_CYCLES));
    csr_write(CSR_MHPMCOUNTER3, 64'd1000);
    for (int k = 0; k < 6; k++) begin
      int unsigned after;
      after = clk_count - hpm_wr_cycle;
      rd(CSR_MHPMCOUNTER3);
      expect_eq($sformatf("mhpmcounter3 (cycles) %0d cycles after its write", after), rv,
                64'd1000 + ((after >= 3) ? 64'(after - 3) : 64'd0));
      @(posedge clk);
      #1;
    end
    csr_write(CSR_MCYCLE, 64'd5000);
    for (int k = 0; k < 6; k++) begin
      rd(CSR_MCYCLE);
      expect_eq($sformatf("mcycle %0d cycles after its write", clk_count - hpm_wr_cycle), rv,
                64'd5000 + 64'(clk_count - hpm_wr_cycle - 1));
      @(posedge clk);
      #1;
    end
  endtask

  // ------------------------------------------------------------------------------------
  // Part 3: ordering at commit
  // ------------------------------------------------------------------------------------
  // CSR writes that restart fetch after them (rename marks them): every register but the
  // trap state read at commit, the scratch registers and the counter values (rename's
  // specification).
  function automatic logic side_effect_csr(csr_addr_t a);
    return !(a inside {CSR_SSCRATCH, CSR_SEPC, CSR_SCAUSE, CSR_STVAL, CSR_STVEC, CSR_MSCRATCH,
                       CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MTVEC, CSR_MEDELEG, CSR_DPC,
                       CSR_DSCRATCH0, CSR_MCYCLE, CSR_MINSTRET} ||
             (a >= CSR_MHPMCOUNTER3 && a <= 12'hB1F));
  endfunction

  int unsigned        sfence_cycle;
  int unsigned        sfence_pulses;
  int unsigned        flush_cycle;
  logic               sfence_use_va;
  xlen_t              sfence_va;
  logic               sfence_use_as;
  logic        [15:0] sfence_as;

  always @(posedge clk) clk_count++;

  always @(negedge clk) begin
    if (!rst && ctrl.sfence_vma) begin
      sfence_cycle  = clk_count;
      sfence_use_va = ctrl.sfence_use_vaddr;
      sfence_va     = ctrl.sfence_vaddr;
      sfence_use_as = ctrl.sfence_use_asid;
      sfence_as     = ctrl.sfence_asid;
      sfence_pulses++;
    end
    if (!rst && fl.flush_all) flush_cycle = clk_count;
  end

  // Whether the instruction with identifier id retired (since retired_ids was last cleared:
  // identifiers are used again as the ROB wraps).
  function automatic logic was_retired(rob_id_t id);
    foreach (retired_ids[i]) if (retired_ids[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  // Privileged specification, "Wait for Interrupt": an interrupt that wakes a WFI is taken on
  // the instruction after it, so the WFI retires and xepc is its successor. The WFI waits with
  // an ALU op behind it; the interrupt arrives after `delay` cycles (0: already pending).
  // Raises the machine timer line (s_ext clear) or the supervisor external line.
  task automatic raise_irq(logic s_ext);
    if (s_ext) sys.irq_s_ext = 1'b1;
    else sys.irq_m_timer = 1'b1;
  endtask

  task automatic wfi_irq(string what, int unsigned delay, xlen_t vec, csr_addr_t epc_csr,
                         csr_addr_t cause_csr, xlen_t cause, logic s_ext);
    rob_alloc_t  e   [$];
    rob_id_t     ids [$];
    logic        f;
    xlen_t       pc;
    int unsigned ntr;
    e.push_back(mk(FU_SYS, OP_WFI));
    e.push_back(mk(FU_ALU, OP_ADD));
    e[0].instr = 32'h1050_0073;
    retired_ids.delete();
    if (delay == 0) raise_irq(s_ext);
    alloc(e, ids);
    if (delay != 0) begin
      repeat (delay) next_cycle();
      expect_eq({what, ": WFI sleeps"}, 64'(sys.wfi_sleep), 1);
      expect_eq({what, ": nothing retired while sleeping"}, 64'(was_retired(ids[0])), 0);
      raise_irq(s_ext);
    end
    ntr = n_trace_traps;
    settle(f, pc);
    expect_eq({what, ": interrupt taken"}, 64'(f), 1);
    expect_eq({what, ": trap vector"}, pc, vec);
    expect_eq({what, ": the WFI retired"}, 64'(was_retired(ids[0])), 1);
    expect_eq({what, ": its successor did not"}, 64'(was_retired(ids[1])), 0);
    rd(epc_csr);
    expect_eq({what, ": epc is the instruction after the WFI"}, rv, e[0].pc + 64'd4);
    rd(cause_csr);
    expect_eq({what, ": cause"}, rv, cause);
    expect_eq({what, ": trace shows the trap"}, 64'(n_trace_traps), 64'(ntr + 1));
    expect_eq({what, ": trace trap pc"}, tr_pc, e[0].pc + 64'd4);
  endtask

  task automatic order_phase();
    rob_alloc_t  e   [$];
    rob_id_t     ids [$];
    logic        f;
    xlen_t       pc;
    xlen_t       at;
    xlen_t       r;
    logic        ill;
    logic        trp;
    int unsigned nf;
    int unsigned np;

    // WFI woken by a machine timer interrupt, in M, pending before or after the WFI waits.
    csr_write(CSR_MTVEC, Mtvec);
    csr_write(CSR_MIE, 64'h80);
    for (int d = 0; d < 2; d++) begin
      rd(CSR_MSTATUS);
      csr_write(CSR_MSTATUS, rv | 64'h8);
      wfi_irq(d == 0 ? "WFI in M, interrupt pending" : "WFI in M, interrupt while waiting",
              d == 0 ? 0 : 6, Mtvec, CSR_MEPC, CSR_MCAUSE, 64'h8000_0000_0000_0007, 1'b0);
      sys.irq_m_timer = 1'b0;
    end
    // WFI in S woken by a supervisor external interrupt delegated to S.
    csr_write(CSR_MIDELEG, 64'h200);
    csr_write(CSR_MIE, 64'h200);
    go_priv(PRIV_S);
    rd(CSR_SSTATUS);
    csr_write(CSR_SSTATUS, rv | 64'h2);
    wfi_irq("WFI in S", 6, Stvec, CSR_SEPC, CSR_SCAUSE, 64'h8000_0000_0000_0009, 1'b1);
    sys.irq_s_ext = 1'b0;
    expect_eq("WFI in S: privilege S", 64'(ctrl.priv), 64'(PRIV_S));
    sys_instr(OP_ECALL, f, pc, at);
    expect_eq("back to M", 64'(ctrl.priv), 64'(PRIV_M));
    csr_write(CSR_MIDELEG, 64'h0);
    csr_write(CSR_MIE, 64'h0);

    // SFENCE.VMA, all four forms: the TLB update (ctrl_o.sfence_vma with the filters) comes
    // first, and the flush that restarts fetch after it only in a later cycle; an instruction
    // behind it does not retire.
    for (int form = 0; form < 4; form++) begin
      e.delete();
      e.push_back(mk(FU_SYS, OP_SFENCE_VMA));
      e.push_back(mk(FU_ALU, OP_ADD));
      e[0].instr = {
        7'b0001001, 5'((form & 2) ? 11 : 0), 5'((form & 1) ? 10 : 0), 3'b000, 5'b00000, 7'b1110011
      };
      e[0].rd_preg = preg_t'(33);  // the register of rs1 (prf value 99)
      e[0].old_preg = preg_t'(34);  // the register of rs2 (prf value 102)
      np = sfence_pulses;
      retired_ids.delete();
      alloc(e, ids);
      settle(f, pc);
      expect_eq("SFENCE.VMA flushes", 64'(f), 1);
      expect_eq("SFENCE.VMA restarts after it", pc, e[0].pc + 64'd4);
      expect_eq("SFENCE.VMA: one TLB update", 64'(sfence_pulses), 64'(np + 1));
      expect_eq("SFENCE.VMA: the update precedes the restart", 64'(flush_cycle > sfence_cycle), 1);
      expect_eq("SFENCE.VMA retired", 64'(was_retired(ids[0])), 1);
      expect_eq("SFENCE.VMA: the next instruction did not retire", 64'(was_retired(ids[1])), 0);
      expect_eq("SFENCE.VMA: address filter used", 64'(sfence_use_va), 64'((form & 1) != 0));
      if (form & 1) expect_eq("SFENCE.VMA: address", sfence_va, 64'd99);
      expect_eq("SFENCE.VMA: ASID filter used", 64'(sfence_use_as), 64'((form & 2) != 0));
      if (form & 2) expect_eq("SFENCE.VMA: ASID", 64'(sfence_as), 64'd102);
    end

    // Ordering violation: the load completed, then a second report on the store port asks
    // for a refetch while an older store is not done. The store retires; the load does not,
    // and fetch restarts at the load.
    for (int same = 0; same < 2; same++) begin
      complete_t rp;
      e.delete();
      e.push_back(mk(FU_ST, OP_STORE));
      e.push_back(mk(FU_LD, OP_LOAD));
      e.push_back(mk(FU_ALU, OP_ADD));
      retired_ids.delete();
      alloc(e, ids);
      rp         = '0;
      rp.valid   = 1'b1;
      rp.rob_id  = ids[1];
      lc.port[0] = rp;
      foreach (q[i]) if (q[i].id == ids[1]) q[i].completed = 1'b1;
      if (!same) next_cycle();
      rp.refetch = 1'b1;
      lc.port[2] = rp;
      next_cycle();
      complete(ids[2], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
      repeat (3) next_cycle();
      expect_eq("refetch: nothing retires before the store", 64'(was_retired(ids[1])), 0);
      complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
      settle(f, pc);
      expect_eq("refetch of a completed load: flush", 64'(f), 1);
      expect_eq("refetch of a completed load: restart at the load", pc, e[1].pc);
      expect_eq("refetch: the older store retired", 64'(was_retired(ids[0])), 1);
      expect_eq("refetch: the load did not retire", 64'(was_retired(ids[1])), 0);
    end

    // CSR writes: a scratch register retires without a restart and the instruction behind it
    // retires too; a write of mie (interrupt enables) restarts fetch after it; a read does not.
    e.delete();
    e.push_back(mk(FU_CSR, OP_CSRRW));
    e.push_back(mk(FU_ALU, OP_ADD));
    e[0].instr = {CSR_SSCRATCH, 5'd1, 3'b001, 5'd2, 7'b1110011};
    retired_ids.delete();
    alloc(e, ids);
    csr.valid  = 1'b1;
    csr.op     = OP_CSRRW;
    csr.addr   = CSR_SSCRATCH;
    csr.wdata  = 64'h5a5a;
    csr.write  = 1'b1;
    csr.rob_id = ids[0];
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    complete(ids[1], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(f, pc);
    expect_eq("sscratch write: no flush", 64'(f), 0);
    expect_eq("sscratch write: the next instruction retired", 64'(was_retired(ids[1])), 1);
    rd(CSR_SSCRATCH);
    expect_eq("sscratch written at commit", rv, 64'h5a5a);
    csr_instr(CSR_MIE, OP_CSRRS, 64'h0, 1'b1, r, ill, trp, pc);
    expect_eq("mie write restarts fetch", 64'(trp), 1);
    csr_instr(CSR_MSTATUS, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("mstatus read: no flush", 64'(trp), 0);
    csr_instr(CSR_MINSTRET, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
    expect_eq("minstret read: no flush", 64'(trp), 0);

    // FENCE with an instruction behind it: both retire, nothing is fetched again.
    e.delete();
    e.push_back(mk(FU_SYS, OP_FENCE));
    e.push_back(mk(FU_ALU, OP_ADD));
    e[0].instr = 32'h0ff0_000f;
    nf = flush_pc.size();
    retired_ids.delete();
    alloc(e, ids);
    complete(ids[1], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(f, pc);
    expect_eq("FENCE RW,RW: no flush", 64'(flush_pc.size() == nf), 1);
    expect_eq("FENCE RW,RW: the next instruction retired", 64'(was_retired(ids[1])), 1);

    // A taken branch alone in the last retiring slot shows as taken in the trace.
    e.delete();
    e.push_back(mk(FU_BRU, OP_BEQ));
    e[0].br_taken = 1'b1;
    np = n_taken_last;
    alloc(e, ids);
    complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
    settle(f, pc);
    next_cycle();
    expect_eq("taken branch in the last slot traced as taken", 64'(n_taken_last), 64'(np + 1));
  endtask

  `include "tb_rob_debug.svh"
  `include "tb_rob_csr.svh"
  `include "tb_rob_trig.svh"

  // FENCE.I interlock: a data-cache model answers every fence_i pulse with one clean-done
  // pulse after a random 3 to 40 cycles (as the load-store unit and the cache do when no clean
  // is outstanding). A FENCE.I requests its clean (first pulse), may restart fetch only after
  // that done, and retires with a second pulse; a pulse while a clean is outstanding is an
  // error (the model would merge it).
  int unsigned n_fence_pulses;
  int unsigned n_clean_done;
  int unsigned clean_due;
  bit          clean_busy;
  initial begin
    clean.done   = 1'b0;
    clean_busy   = 0;
    n_clean_done = 0;
  end
  always @(posedge clk) begin
    clean.done <= 1'b0;
    if (rst) begin
      clean_busy = 0;
    end else begin
      if (ctrl.fence_i) begin
        if (clean_busy) fail("fence_i pulse while a clean is outstanding");
        clean_busy = 1;
        clean_due  = $urandom_range(3, 40);
      end else if (clean_busy && clean_due > 0) begin
        clean_due--;
      end else if (clean_busy) begin
        clean.done <= 1'b1;
        clean_busy = 0;
        n_clean_done++;
      end
    end
  end
  always @(negedge clk) if (!rst && ctrl.fence_i) n_fence_pulses++;

  initial begin
    int unsigned seed;
    seed = 32'h5eed_00b0;
    void'($urandom(seed));
    errors              = 0;
    cycle               = 0;
    n_retired           = 0;
    n_kills             = 0;
    n_checks            = 0;
    n_resets            = 0;
    n_fence_pulses      = 0;
    n_trace_traps       = 0;
    n_taken_last        = 0;
    n_flush_with_commit = 0;
    sfence_pulses       = 0;
    clk_count           = 0;
    pc_next             = 64'h8000_0000;
    idle_inputs();
    sys.irq_m_ext   = 1'b0;
    sys.irq_m_timer = 1'b0;
    sys.irq_m_soft  = 1'b0;
    sys.irq_s_ext   = 1'b0;
    dbg.halt_req    = 1'b0;
    dbg.reset_halt  = 1'b0;
    sys.time_value  = 64'd0;
    sys.hart_id     = 64'd0;
    sys.boot_addr   = 64'h8000_0000;
    rst             = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    rst = 1'b0;
    random_phase();
    directed_phase();
    order_phase();
    debug_phase();
    csr_phase();
    trig_phase();
    if (n_fence_pulses != 4) fail($sformatf("%0d fence_i pulses, expected 4", n_fence_pulses));
    if (n_taken_last < 20) fail($sformatf("%0d taken branches in a last slot", n_taken_last));
    if (n_flush_with_commit == 0) fail("no flush broadcast with the retirements of its decision");
    if (errors == 0 && n_retired > 10000 && n_kills > 50 && n_resets == 1) begin
      $display("PASS rob retired %0d kills %0d directed checks %0d", n_retired, n_kills, n_checks);
      $finish;
    end else begin
      $display("FAIL rob errors %0d retired %0d kills %0d checks %0d", errors, n_retired, n_kills,
               n_checks);
      $fatal(1);
    end
  end

endmodule
