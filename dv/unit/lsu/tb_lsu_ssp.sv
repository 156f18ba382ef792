// Unit bench of the store-set predictor (wh_lsu_ssp) against an independent model
// (tb_lsu_ssp_model), from the load-store unit's document and the store-sets scheme. The
// predictor runs with a clear period of 2^12 cycles. Directed: no prediction after reset;
// a trained pair predicts across groups and within a group (store in an earlier slot); a
// load before its store in a group gets the previous store of the set; the LFST entry is
// dropped when the store's address is written and when the store is killed (branch kill,
// flush); two sets merge into the smaller ID; SSIT aliasing by instruction address; a
// training request in the cycle after an accepted one is dropped, three cycles later
// taken; the clear (its period and length, training dropped during it, loads allocated
// during it unpredicted, every set gone after it). Random: allocation groups, trainings,
// store addresses, kills and flushes, every load's prediction compared with the model.
// Branch masks (architecture document, "Branch masks"): a checkpointed branch stands before
// every allocation group, the last BrWindow of them unresolved; each allocated instruction
// carries their bits, the oldest is resolved (resolve_mask) in the cycle the next group is
// allocated, and a branch kill is one of them mispredicting (kill_mask with br_kill), which
// the model applies as a kill of everything younger than the branch.
// Prints PASS lsu-ssp or FAIL.
module tb;
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;

  localparam int unsigned ClearLog = 12;
  localparam int unsigned W = DecodeWidth;
  localparam int unsigned RobW = $bits(rob_id_t);
  localparam int unsigned RandomSteps = 4000;
  // Unresolved branches at group starts: one fewer than the checkpoints, at most three, so a
  // checkpoint freed by a resolution is reused one allocation later.
  localparam int unsigned BrWindow = (BranchCkpts - 1 < 3) ? (BranchCkpts - 1) : 3;

  typedef tb_lsu_ssp_model#(SsitEntries, LfstEntries, LqEntries, SqEntries, RobW) model_t;

  logic                    clk;
  logic                    rst;
  logic     [       W-1:0] alloc_load;
  logic     [       W-1:0] alloc_store;
  rob_id_t  [       W-1:0] alloc_rob;
  xlen_t    [       W-1:0] alloc_pc;
  lq_idx_t                 lq_tail;
  sq_idx_t                 sq_tail;
  logic                    br_kill;
  rob_id_t                 br_rob_id;
  br_mask_t [       W-1:0] alloc_mask;
  br_mask_t                kill_mask;
  br_mask_t                resolve_mask;
  logic                    flush_all;
  logic                    st_addr_we;
  sq_idx_t                 st_addr_idx;
  lq_idx_t  [LsuPipes-1:0] dep_lq_idx;
  ss_dep_t  [LsuPipes-1:0] dep;
  logic     [LsuPipes-1:0] dep_ready;
  logic                    train;
  lq_idx_t                 train_lq;
  sq_idx_t                 train_sq;
  logic                    trained;
  logic                    clearing;

  wh_lsu_ssp #(
      .ClearPeriodLog(ClearLog)
  ) dut (
      .clk_i          (clk),
      .rst_i          (rst),
      .alloc_load_i   (alloc_load),
      .alloc_store_i  (alloc_store),
      .alloc_rob_i    (alloc_rob),
      .alloc_pc_i     (alloc_pc),
      .alloc_br_mask_i(alloc_mask),
      .lq_tail_i      (lq_tail),
      .sq_tail_i      (sq_tail),
      .br_kill_i      (br_kill),
      .kill_mask_i    (kill_mask),
      .resolve_mask_i (resolve_mask),
      .flush_all_i    (flush_all),
      .st_addr_we_i   (st_addr_we),
      .st_addr_idx_i  (st_addr_idx),
      .dep_lq_idx_i   (dep_lq_idx),
      .dep_o          (dep),
      .dep_ready_o    (dep_ready),
      .train_i        (train),
      .train_lq_i     (train_lq),
      .train_sq_i     (train_sq),
      .trained_o      (trained),
      .clearing_o     (clearing)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  model_t m;
  int errors;
  int checks;
  longint unsigned cycle;
  longint unsigned clear_rise[$];
  longint unsigned clear_fall[$];
  int unsigned lq_next;
  int unsigned sq_next;
  int unsigned rob_next;  // {wrap, index} as one counter
  int unsigned live_stores[$];  // store-queue indices whose address is not written yet
  bit [RobW-1:0] live_rob[$];
  bit prev_clearing;
  string groups[$];  // the last allocation groups, for the error messages
  // Unresolved branches, oldest first: the checkpoint bit and the first ROB position (as
  // rob_next counts) of the group the branch stands before.
  int unsigned br_bit[$];
  int unsigned br_pos[$];
  int unsigned n_br_kill;
  int unsigned n_br_resolve;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      prev_clearing <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      prev_clearing <= clearing;
      if (clearing && !prev_clearing) clear_rise.push_back(cycle);
      if (!clearing && prev_clearing) clear_fall.push_back(cycle);
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endfunction

  task automatic idle_inputs();
    alloc_load   = '0;
    alloc_store  = '0;
    br_kill      = 1'b0;
    kill_mask    = '0;
    resolve_mask = '0;
    flush_all    = 1'b0;
    st_addr_we   = 1'b0;
    train        = 1'b0;
  endtask

  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      idle_inputs();
    end
  endtask

  function automatic bit [RobW-1:0] rob_of(int unsigned n);
    // ROB identifier n allocations after reset: index n mod entries, wrap bit toggling.
    return {1'(n / RobEntries), RobIdxWidth'(n % RobEntries)};
  endfunction

  // One allocation group; kinds[s] = 0 none, 1 load, 2 store. Returns the load-queue
  // indices of its loads. The model reads the SSIT as it was before the group.
  task automatic alloc_group(int kinds[W], longint unsigned pcs[W], output int unsigned lqs[$],
                             input bit during_clear = 1'b0);
    int unsigned nl = 0;
    int unsigned ns = 0;
    bit v[W];
    int unsigned id[W];
    lqs = {};
    for (int s = 0; s < W; s++) begin
      int unsigned i = m.index(pcs[s]);
      v[s]  = m.ssit_valid[i] && !during_clear;
      id[s] = m.ssit_id[i];
    end
    lq_tail = lq_idx_t'(lq_next);
    sq_tail = sq_idx_t'(sq_next);
    // The branch before this group takes a checkpoint that no unresolved branch holds; the
    // oldest is resolved in this cycle once more than BrWindow are unresolved.
    begin
      br_mask_t busy;
      br_mask_t gm;
      int unsigned b;
      busy = '0;
      foreach (br_bit[k]) busy[br_bit[k]] = 1'b1;
      b = 0;
      while (busy[b]) b++;
      br_bit.push_back(b);
      br_pos.push_back(rob_next);
      if (br_bit.size() > BrWindow) begin
        resolve_mask[br_bit[0]] = 1'b1;
        void'(br_bit.pop_front());
        void'(br_pos.pop_front());
        n_br_resolve++;
      end
      gm = '0;
      foreach (br_bit[k]) gm[br_bit[k]] = 1'b1;
      // The group's masks hold the bit resolved in this cycle too: the unit clears it from
      // the entries it writes now.
      gm = gm | resolve_mask;
      for (int s = 0; s < W; s++) alloc_mask[s] = gm;
    end
    for (int s = 0; s < W; s++) begin
      alloc_load[s]  = (kinds[s] == 1);
      alloc_store[s] = (kinds[s] == 2);
      alloc_pc[s]    = xlen_t'(pcs[s]);
      alloc_rob[s]   = rob_id_t'(rob_of(rob_next + s));
      if (kinds[s] == 1) begin
        int unsigned lqi = (lq_next + nl) % LqEntries;
        m.alloc_load(lqi, pcs[s], v[s], id[s]);
        lqs.push_back(lqi);
        nl++;
      end else if (kinds[s] == 2) begin
        int unsigned sqi = (sq_next + ns) % SqEntries;
        m.alloc_store(sqi, pcs[s], rob_of(rob_next + s), v[s], id[s]);
        live_stores.push_back(sqi);
        live_rob.push_back(rob_of(rob_next + s));
        ns++;
      end
    end
    begin
      string g = $sformatf("rob %0h:", rob_of(rob_next));
      for (int k = 0; k < W; k++) begin
        g = {
          g,
          $sformatf(
              " %s pc %0h ssit %0d/%0d",
              (kinds[k] == 1) ? "ld" : (kinds[k] == 2) ? "st" : "--",
              pcs[k],
              v[k],
              id[k]
          )
        };
      end
      groups.push_back(g);
      if (groups.size() > 3) void'(groups.pop_front());
    end
    lq_next  = (lq_next + nl) % LqEntries;
    sq_next  = (sq_next + ns) % SqEntries;
    rob_next = (rob_next + W) % (2 * RobEntries);
    step();
  endtask

  // Compares the recorded prediction of each load with the model (two cycles after the
  // allocation, two loads a cycle on the two pipe ports).
  task automatic check_loads(int unsigned lqs[$], string what);
    step();
    for (int k = 0; k < lqs.size(); k += LsuPipes) begin
      for (int p = 0; p < LsuPipes; p++) dep_lq_idx[p] = lq_idx_t'(lqs[(k+p)%lqs.size()]);
      #1;
      for (int p = 0; p < LsuPipes && k + p < lqs.size(); p++) begin
        model_t::dep_t e = m.lq_dep[lqs[k+p]];
        checks++;
        if (!dep_ready[p]) fail($sformatf("%s: load %0d prediction not ready", what, lqs[k+p]));
        if (dep[p].valid != e.valid || (e.valid && (int'(dep[p].idx) != e.idx ||
            RobW'(dep[p].rob) != e.rob))) begin
          fail($sformatf(
               "%s: load %0d predicted valid %0d sq %0d rob %0h, model %0d %0d %0h",
               what,
               lqs[k+p],
               dep[p].valid,
               dep[p].idx,
               dep[p].rob,
               e.valid,
               e.idx,
               e.rob
               ));
          foreach (groups[g]) $display("  group %s", groups[g]);
        end
      end
      step();
    end
  endtask

  // Training between load-queue entry lqi and store-queue entry sqi; `expect_taken` from the
  // document (not taken during a training or a clear). A violation is found at the earliest
  // several cycles after the load's allocation (it must have executed), so the request
  // comes `gap` cycles after the last allocation (0: in this cycle, for the dropped request).
  task automatic do_train(int unsigned lqi, int unsigned sqi, bit expect_taken, string what,
                          int gap = 3);
    if (gap > 0) step(gap);
    train    = 1'b1;
    train_lq = lq_idx_t'(lqi);
    train_sq = sq_idx_t'(sqi);
    #1;
    checks++;
    if (trained != expect_taken)
      fail($sformatf("%s: trained_o %0d, expected %0d", what, trained, expect_taken));
    if (expect_taken) m.train(lqi, sqi);
    step();
  endtask

  // A store's address and a kill come at least a cycle after the allocation cycle's
  // successor, in which the LFST is written (a kill in that cycle is not specified).
  task automatic store_addr(int unsigned sqi);
    step();
    st_addr_we  = 1'b1;
    st_addr_idx = sq_idx_t'(sqi);
    m.store_address(sqi);
    for (int i = 0; i < live_stores.size(); i++) begin
      if (live_stores[i] == sqi) begin
        live_stores.delete(i);
        live_rob.delete(i);
        break;
      end
    end
    step();
  endtask

  // A flush, or the misprediction of the branch before the group allocated k groups ago
  // (k = 0: the last one): everything from that group on is killed.
  task automatic kill_group(int unsigned k, bit all);
    bit [RobW-1:0] rob;
    step();
    br_kill   = !all;
    flush_all = all;
    rob       = '0;
    if (all) begin
      br_bit.delete();
      br_pos.delete();
    end else begin
      int unsigned i = br_bit.size() - 1 - k;
      rob = rob_of((br_pos[i] + 2 * RobEntries - 1) % (2 * RobEntries));
      kill_mask[br_bit[i]] = 1'b1;
      while (br_bit.size() > i) begin
        void'(br_bit.pop_back());
        void'(br_pos.pop_back());
      end
      n_br_kill++;
    end
    br_rob_id = rob_id_t'(rob);
    m.kill(rob, all);
    for (int i = live_stores.size() - 1; i >= 0; i--) begin
      if (all || model_t::younger(live_rob[i], rob)) begin
        live_stores.delete(i);
        live_rob.delete(i);
      end
    end
    step();
  endtask

  // A group of one instruction.
  task automatic one(int kind, longint unsigned pc, output int unsigned lqs[$]);
    int kinds[W];
    longint unsigned pcs[W];
    foreach (kinds[s]) begin
      kinds[s] = 0;
      pcs[s]   = 64'h8000_0000;
    end
    kinds[0] = kind;
    pcs[0]   = pc;
    alloc_group(kinds, pcs, lqs);
  endtask

  task automatic wait_clear_done();
    int n = 0;
    while (clearing && n < 100000) begin
      step();
      n++;
    end
    step(2);
  endtask

  localparam longint unsigned PcL = 64'h8000_1000;  // a load
  localparam longint unsigned PcS = 64'h8000_1010;  // its store
  localparam longint unsigned PcL2 = 64'h8000_1100;
  localparam longint unsigned PcS2 = 64'h8000_1110;

  task automatic directed();
    int unsigned lqs[$];
    int unsigned lq_a;
    int unsigned sq_a;
    int kinds[W];
    longint unsigned pcs[W];
    // Untrained: no prediction.
    one(2, PcS, lqs);
    sq_a = live_stores[$];
    one(1, PcL, lqs);
    lq_a = lqs[0];
    check_loads(lqs, "untrained");
    // Train the pair; a request in the next cycle is dropped.
    do_train(lq_a, sq_a, 1'b1, "first training");
    do_train(lq_a, sq_a, 1'b0, "training in the cycle after a training", 0);
    step(3);
    store_addr(sq_a);
    // Across groups: the load names the last fetched store of the set.
    one(2, PcS, lqs);
    sq_a = live_stores[$];
    one(1, PcL, lqs);
    check_loads(lqs, "trained, store in an earlier group");
    // The store's address is written: the next load of the set names nothing.
    store_addr(sq_a);
    one(1, PcL, lqs);
    check_loads(lqs, "after the store's address");
    // Same group, store before load; then load before store (previous store or none).
    if (W >= 2) begin
      foreach (kinds[s]) begin
        kinds[s] = 0;
        pcs[s]   = 64'h8000_0000;
      end
      kinds[0] = 2;
      pcs[0]   = PcS;
      kinds[1] = 1;
      pcs[1]   = PcL;
      alloc_group(kinds, pcs, lqs);
      check_loads(lqs, "store and load in one group");
      kinds[0] = 1;
      pcs[0]   = PcL;
      kinds[1] = 2;
      pcs[1]   = PcS;
      alloc_group(kinds, pcs, lqs);
      check_loads(lqs, "load before its store in one group");
    end
    // Branch kill of the set's last store: the LFST entry goes.
    one(2, PcS, lqs);
    kill_group(0, 1'b0);
    one(1, PcL, lqs);
    check_loads(lqs, "after a kill of the store");
    // A kill of younger instructions only keeps it.
    one(2, PcS, lqs);
    one(0, 0, lqs);
    kill_group(0, 1'b0);
    one(1, PcL, lqs);
    check_loads(lqs, "after a kill of younger instructions");
    kill_group(0, 1'b1);
    one(1, PcL, lqs);
    check_loads(lqs, "after a flush");
    // A second set, then a merge: the smaller ID wins for both instructions trained.
    one(2, PcS2, lqs);
    sq_a = live_stores[$];
    one(1, PcL2, lqs);
    do_train(lqs[0], sq_a, 1'b1, "second set");
    step(3);
    one(1, PcL2, lqs);
    lq_a = lqs[0];
    one(2, PcS, lqs);
    sq_a = live_stores[$];
    do_train(lq_a, sq_a, 1'b1, "merge");
    step(3);
    one(2, PcS, lqs);
    one(1, PcL2, lqs);
    check_loads(lqs, "merged set, load of the second set after the first set's store");
    one(2, PcS2, lqs);
    one(1, PcL, lqs);
    check_loads(lqs, "merged set, load of the first set after the second set's store");
    // Aliasing: an address SsitEntries x 2 bytes away shares the entry.
    one(2, PcS + 2 * SsitEntries, lqs);
    one(1, PcL + 4 * SsitEntries, lqs);
    check_loads(lqs, "aliasing instruction addresses");
    while (live_stores.size() > 0) store_addr(live_stores[0]);
  endtask

  // The clear: period 2^ClearLog, one SSIT entry a cycle; training dropped during it, loads
  // allocated during it unpredicted, no set left after it.
  task automatic clear_check();
    int unsigned lqs[$];
    int unsigned sq_a;
    int n = 0;
    while (!clearing && n < (2 ** ClearLog) + 16) begin
      step();
      n++;
    end
    if (!clearing) fail("no clear within the period");
    m.clear();
    step(2);
    one(2, PcS, lqs);
    sq_a = live_stores[$];
    one(1, PcL, lqs);
    check_loads(lqs, "load allocated during the clear");
    do_train(lqs[0], sq_a, 1'b0, "training during the clear");
    wait_clear_done();
    store_addr(sq_a);
    one(2, PcS, lqs);
    one(1, PcL, lqs);
    check_loads(lqs, "after the clear");
    while (live_stores.size() > 0) store_addr(live_stores[0]);
  endtask

  // Cycles to the next clear, from the first two observed (period checked separately).
  function automatic longint unsigned to_next_clear();
    longint unsigned period = 2 ** ClearLog;
    longint unsigned first = clear_rise[0];
    return period - ((cycle - first) % period);
  endfunction

  localparam int unsigned PcPool = 12;

  task automatic random_phase();
    longint unsigned pool[PcPool];
    int unsigned lqs[$];
    int kinds[W];
    longint unsigned pcs[W];
    int unsigned recent_lq[$];
    for (int i = 0; i < PcPool; i++) begin
      pool[i] = 64'h8000_2000 + 4 * $urandom_range(0, 63);
      if (i % 4 == 3) pool[i] = pool[i-1] + 2 * SsitEntries;  // alias of the previous
    end
    for (int s = 0; s < RandomSteps; s++) begin
      int r = $urandom_range(0, 99);
      // Keep away from the clear (tested above): nothing within 12 cycles before it or
      // during it.
      if (clearing || to_next_clear() < 12) begin
        int n = 0;
        if (!clearing) step(int'(to_next_clear()));
        while (!clearing && n < 32) begin
          step();
          n++;
        end
        while (clearing) step();
        m.clear();
        step(2);
        continue;
      end
      if (live_stores.size() > SqEntries / 2) begin
        store_addr(live_stores[0]);
      end else if (r < 50) begin
        for (int k = 0; k < W; k++) begin
          kinds[k] = $urandom_range(0, 2);
          pcs[k]   = pool[$urandom_range(0, PcPool-1)];
        end
        alloc_group(kinds, pcs, lqs);
        check_loads(lqs, "random group");
        foreach (lqs[i]) recent_lq.push_back(lqs[i]);
        while (recent_lq.size() > 4) void'(recent_lq.pop_front());
      end else if (r < 65 && recent_lq.size() > 0 && live_stores.size() > 0) begin
        do_train(recent_lq[$urandom_range(0, recent_lq.size()-1)], live_stores[$urandom_range(
                 0, live_stores.size()-1)], 1'b1, "random training");
        step(3);
      end else if (r < 85 && live_stores.size() > 0) begin
        store_addr(live_stores[$urandom_range(0, live_stores.size()-1)]);
      end else if (r < 95) begin
        // Kill everything younger than one of the last few allocations.
        if (br_bit.size() > 0) kill_group($urandom_range(0, br_bit.size() - 1), 1'b0);
      end else if (r < 97) begin
        kill_group(0, 1'b1);
      end else begin
        step($urandom_range(1, 5));
      end
    end
  endtask

  initial begin
    m = new();
    idle_inputs();
    dep_lq_idx = '0;
    lq_tail = '0;
    sq_tail = '0;
    alloc_pc = '0;
    alloc_rob = '0;
    alloc_mask = '0;
    br_rob_id = '0;
    n_br_kill = 0;
    n_br_resolve = 0;
    st_addr_idx = '0;
    train_lq = '0;
    train_sq = '0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;
    // The clear after reset.
    step();
    if (!clearing) fail("no clear after reset");
    wait_clear_done();
    directed();
    clear_check();
    random_phase();
    // Period and length of every clear observed.
    for (int i = 0; i < clear_fall.size() && i < clear_rise.size(); i++) begin
      longint unsigned len;
      len = clear_fall[i] - clear_rise[i];
      checks++;
      if (len < SsitEntries || len > SsitEntries + 1)
        fail($sformatf("clear %0d lasted %0d cycles, SSIT has %0d entries", i, len, SsitEntries));
    end
    for (int i = 2; i < clear_rise.size(); i++) begin
      checks++;
      if (clear_rise[i] - clear_rise[i-1] != 2 ** ClearLog)
        fail($sformatf(
             "clears %0d cycles apart, period %0d", clear_rise[i] - clear_rise[i-1], 2 ** ClearLog
             ));
    end
    if (clear_rise.size() < 4) fail($sformatf("only %0d clears seen", clear_rise.size()));
    if ((n_br_kill == 0) || (n_br_resolve == 0))
      fail($sformatf("branch kills %0d, resolutions %0d", n_br_kill, n_br_resolve));
    if (errors == 0 && checks > 1000)
      $display(
          "PASS lsu-ssp (%0d checks, %0d clears, %0d branch kills, %0d resolutions)",
          checks,
          clear_rise.size(),
          n_br_kill,
          n_br_resolve
      );
    else $display("FAIL lsu-ssp (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL lsu-ssp: watchdog");
    $finish;
  end

endmodule
