// Directed bench of the load-store unit's memory-ordering machinery, from the LSU
// specification (memory-ordering speculation, store-set predictor). The bench plays rename,
// the scheduler and the ROB with one store and one younger load at a time, against the cache
// model in hit-only mode:
//   * overlap shapes: the load issues before the older store's address is known and takes
//     its value from the cache; when the store issues, a refetch report for the load must come
//     on completion port 2 before the store's own completion, with EV_ORDER_VIOLATION, for an
//     exact, partial, containing and contained overlap and for different sizes; disjoint
//     bytes of the same word and another word give no report;
//   * a load that forwarded from an older store than the real producer is reported too;
//   * store sets: after a violation the same static pair (same PCs) is predicted: the load
//     waits (EV_STORESET_WAIT), no report, and takes the store's data by forwarding; after the
//     predictor's clear period the pair speculates and violates again;
//   * store address and data apart: a load that finds an older covering store with its
//     address and without its data waits (no report, no EV_ORDER_VIOLATION), and forwards the
//     data once the data part has issued; the store completes only after its data part; a
//     data part before the address part, then a load, forwards as well.
// Expected values come from the specification's rules and a byte model of memory. One PASS or
// FAIL line.
module tb;
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import tb_lsu_mem_pkg::*;

  localparam int unsigned ClearLog = 13;  // predictor clear every 8192 cycles here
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

  wh_lsu #(
      .SsClearLog(ClearLog)
  ) dut (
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
      .perf_o       (perf)
  );

  logic        st_fire;
  int unsigned tlb_misses;
  int unsigned dc_misses;

  tb_lsu_cache_model #(
      .HitOnly(1'b1)
  ) u_model (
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

  tb_ctrl_machine u_ctrl (.ctrl(ctrl));

  // ---------------------------------------------------------------------------------------
  // Observation: completions, values, events (sampled every cycle)
  // ---------------------------------------------------------------------------------------
  typedef struct {
    bit    done;
    bit    refetch;
    int    done_at;
    int    refetch_at;
    xlen_t value;
  } obs_t;

  obs_t        obs       [RobEntries];
  int          now;
  int unsigned n_viol_ev;
  int unsigned n_wait_ev;
  int unsigned n_stlf_ev;
  int unsigned fails;

  always @(posedge clk) begin
    if (rst) begin
      now = 0;
      n_viol_ev = 0;
      n_wait_ev = 0;
      n_stlf_ev = 0;
    end else begin
      now++;
      n_viol_ev += 32'(perf.inc[EV_ORDER_VIOLATION]);
      n_wait_ev += 32'(perf.inc[EV_STORESET_WAIT]);
      n_stlf_ev += 32'(perf.inc[EV_STLF]);
      for (int p = 0; p < 3; p++) begin
        if (cpl.port[p].valid) begin
          int i;
          i = int'(cpl.port[p].rob_id.idx);
          if (cpl.port[p].refetch) begin
            obs[i].refetch    = 1'b1;
            obs[i].refetch_at = now;
          end else begin
            obs[i].done    = 1'b1;
            obs[i].done_at = now;
            if ((p < 2) && ldwb.valid[p]) begin
              obs[i].value = ldwb.data[p];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Rename, issue and commit, one group at a time (signals change on the falling edge)
  // ---------------------------------------------------------------------------------------
  rob_id_t next_rob;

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

  typedef struct {
    bit              is_store;
    mem_size_e       size;
    longint unsigned addr;
    logic [63:0]     data;
    xlen_t           pc;
    rob_id_t         rob;
    lq_idx_t         lq_idx;
    sq_idx_t         sq_idx;
  } mop_t;

  // Allocate the operations of g in program order, DecodeWidth a cycle
  task automatic allocate(ref mop_t g[$]);
    int j0 = 0;
    while (j0 < g.size()) begin
      int li = 0;
      int si = 0;
      @(negedge clk);
      alloc.load_valid  = '0;
      alloc.store_valid = '0;
      for (int k = 0; (k < DecodeWidth) && (j0 + k < g.size()); k++) begin
        int j = j0 + k;
        g[j].rob             = next_rob;
        g[j].lq_idx          = lq_idx_t'((int'(alloc.lq_tail) + li) % LqEntries);
        g[j].sq_idx          = sq_idx_t'((int'(alloc.sq_tail) + si) % SqEntries);
        obs[g[j].rob.idx]    = '{default: 0};
        alloc.load_valid[k]  = !g[j].is_store;
        alloc.store_valid[k] = g[j].is_store;
        alloc.rob_id[k]      = g[j].rob;
        alloc.pc[k]          = g[j].pc;
        li += int'(!g[j].is_store);
        si += int'(g[j].is_store);
        next_rob = rob_inc(next_rob);
      end
      j0 += DecodeWidth;
      @(negedge clk);
      alloc.load_valid  = '0;
      alloc.store_valid = '0;
    end
  endtask

  // Register read of one operation on pipe p (stores on pipe 0, with the store parts named
  // by parts: {data, address})
  task automatic issue(int p, mop_t m, input bit [1:0] parts = 2'b11);
    exec_uop_t u = '0;
    while (agu.port_block[p]) @(negedge clk);
    u.fu            = m.is_store ? FU_ST : FU_LD;
    u.op            = m.is_store ? OP_STORE : OP_LOAD;
    u.mem_size      = m.size;
    u.mem_signed    = 1'b0;
    u.imm           = '0;
    u.rd_valid      = !m.is_store;
    u.rd_preg       = preg_t'(m.rob.idx);
    u.rob_id        = m.rob;
    u.lq_idx        = m.lq_idx;
    u.sq_idx        = m.sq_idx;
    agu.valid[p]    = 1'b1;
    agu.uop[p]      = u;
    agu.rs1_data[p] = xlen_t'(m.addr);
    agu.rs2_data[p] = m.data;
    if (p == 0) begin
      agu.st_addr = parts[0];
      agu.st_data = parts[1];
    end
    @(negedge clk);
    agu.valid[p] = 1'b0;
    agu.st_addr  = 1'b1;
    agu.st_data  = 1'b1;
  endtask

  // A store and a younger load of the same doubleword, the store's address and data parts
  // issued apart. data_first: the data part first, then the address part, then the load;
  // otherwise the address part, the load (which must wait for the data), then the data part.
  task automatic split_store(input string name, input bit data_first, input xlen_t spc,
                             input xlen_t lpc);
    mop_t g[$];
    int unsigned viol0 = n_viol_ev;
    int unsigned stlf0 = n_stlf_ev;
    int data_at;
    g.push_back(mop_t
'{
                    is_store: 1'b1,
                    size: MEM_D,
                    addr: TbMemBase + 'h500,
                    data: {$urandom(), $urandom()},
                    pc: spc,
                    default: '0
                });
    g.push_back(mop_t
'{is_store: 1'b0, size: MEM_D, addr: TbMemBase + 'h500, data: '0, pc: lpc, default: '0});
    allocate(g);
    if (data_first) begin
      issue(0, g[0], 2'b10);
      data_at = now;
      repeat (6) @(negedge clk);
      check(!obs[g[0].rob.idx].done, {name, ": store completed without its address"});
      issue(0, g[0], 2'b01);
      repeat (2) @(negedge clk);
      issue(1, g[1]);
    end else begin
      issue(0, g[0], 2'b01);
      repeat (3) @(negedge clk);
      issue(1, g[1]);
      repeat (12) @(negedge clk);
      check(!obs[g[0].rob.idx].done, {name, ": store completed without its data"});
      check(!obs[g[1].rob.idx].done, {name, ": load completed before the store's data"});
      data_at = now;
      issue(0, g[0], 2'b10);
    end
    wait_done(g[0].rob, 40);
    wait_done(g[1].rob, 40);
    repeat (4) @(negedge clk);
    check(obs[g[0].rob.idx].done && (obs[g[0].rob.idx].done_at > data_at), {
          name, ": store did not complete after its data part"});
    check(obs[g[1].rob.idx].done && !obs[g[1].rob.idx].refetch, {
          name, ": load did not complete, or was reported"});
    check(obs[g[1].rob.idx].value == g[0].data, {name, ": load did not forward the data"});
    check((n_viol_ev - viol0) == 0, {name, ": EV_ORDER_VIOLATION counted"});
    check((n_stlf_ev - stlf0) == 1, {name, ": EV_STLF not counted once"});
    retire(g, 2);
    $display("lsu-order: %s: load forwarded %0d, no report", name,
             obs[g[1].rob.idx].value == g[0].data);
  endtask

  // Retire the first n operations of g (a store retires one a cycle), then flush the rest as
  // the ROB does for a refetch, and let the committed stores drain.
  task automatic retire(ref mop_t g[$], input int n);
    for (int k = 0; k < n; k++) begin
      commit.valid[0]    = 1'b1;
      commit.is_load[0]  = !g[k].is_store;
      commit.is_store[0] = g[k].is_store;
      @(negedge clk);
      commit.valid[0] = 1'b0;
      if (g[k].is_store) begin
        wr_arch(g[k].addr, g[k].data << (8 * g[k].addr[2:0]), mask_of(g[k].size, g[k].addr));
      end
    end
    flush.flush_all = 1'b1;
    @(negedge clk);
    flush.flush_all = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  function automatic logic [7:0] mask_of(mem_size_e size, longint unsigned a);
    unique case (size)
      MEM_B:   return 8'h01 << a[2:0];
      MEM_H:   return 8'h03 << a[2:0];
      MEM_W:   return 8'h0f << a[2:0];
      default: return 8'hff << a[2:0];
    endcase
  endfunction

  function automatic xlen_t load_value(logic [63:0] word, longint unsigned a, mem_size_e size);
    logic [63:0] v = word >> (8 * a[2:0]);
    unique case (size)
      MEM_B:   return {56'd0, v[7:0]};
      MEM_H:   return {48'd0, v[15:0]};
      MEM_W:   return {32'd0, v[31:0]};
      default: return v;
    endcase
  endfunction

  task automatic check(bit cond, string what);
    if (!cond) begin
      $display("FAIL lsu-order: %s", what);
      fails++;
    end
  endtask

  task automatic wait_done(rob_id_t r, int limit);
    int t = 0;
    while (!obs[r.idx].done && (t < limit)) begin
      @(negedge clk);
      t++;
    end
  endtask

  // One store and one younger load. The load issues first (loads_first), waits for its value
  // or not, then the store issues. Returns through the observations.
  task automatic pair(input string name, input mem_size_e ssz, input longint unsigned sa,
                      input mem_size_e lsz, input longint unsigned la, input xlen_t spc,
                      input xlen_t lpc, input bit expect_viol, input bit expect_wait);
    mop_t               g        [$];
    mop_t               s;
    mop_t               l;
    logic        [63:0] old_word;
    logic        [63:0] new_word;
    int unsigned        viol0;
    int unsigned        wait0;
    s = mop_t'{
        is_store: 1'b1,
        size: ssz,
        addr: sa,
        data: {$urandom(), $urandom()},
        pc: spc,
        default: '0
    };
    l = mop_t'{is_store: 1'b0, size: lsz, addr: la, data: '0, pc: lpc, default: '0};
    g.push_back(s);
    g.push_back(l);
    viol0 = n_viol_ev;
    wait0 = n_wait_ev;
    allocate(g);
    old_word = arch_word(la);
    new_word = old_word;
    if ((sa >> 3) == (la >> 3)) begin
      new_word = (old_word & ~mask_bits(mask_of(ssz, sa))) |
          ((g[0].data << (8 * sa[2:0])) & mask_bits(mask_of(ssz, sa)));
    end
    repeat (2) @(negedge clk);
    issue(1, g[1]);
    repeat (12) @(negedge clk);
    if (expect_wait) begin
      check(!obs[g[1].rob.idx].done, {name, ": predicted load completed before its store"});
    end else begin
      check(obs[g[1].rob.idx].done, {name, ": load did not complete past the unknown store"});
      check(obs[g[1].rob.idx].value == load_value(old_word, la, lsz), {
            name, ": speculative load value"});
    end
    issue(0, g[0]);
    wait_done(g[0].rob, 40);
    wait_done(g[1].rob, 40);
    repeat (4) @(negedge clk);
    check(obs[g[0].rob.idx].done, {name, ": store did not complete"});
    check(obs[g[1].rob.idx].refetch == expect_viol, $sformatf(
          "%s: refetch report %0d, expected %0d", name, obs[g[1].rob.idx].refetch, expect_viol));
    check((n_viol_ev - viol0) == int'(expect_viol), $sformatf(
          "%s: EV_ORDER_VIOLATION %0d, expected %0d", name, n_viol_ev - viol0, expect_viol));
    if (expect_viol) begin
      check(obs[g[1].rob.idx].refetch_at < obs[g[0].rob.idx].done_at, {
            name, ": store completed before the refetch report"});
    end
    check(((n_wait_ev - wait0) != 0) == expect_wait, $sformatf(
          "%s: EV_STORESET_WAIT %0d, expected a wait %0d", name, n_wait_ev - wait0, expect_wait));
    if (expect_wait) begin
      check(obs[g[1].rob.idx].value == load_value(new_word, la, lsz), {
            name, ": predicted load value (forwarded)"});
    end
    retire(g, expect_viol ? 1 : 2);
    $display("lsu-order: %s: report %0d wait %0d", name, obs[g[1].rob.idx].refetch,
             (n_wait_ev - wait0) != 0);
  endtask

  function automatic logic [63:0] mask_bits(logic [7:0] m);
    logic [63:0] b;
    for (int i = 0; i < 8; i++) begin
      b[8*i+:8] = {8{m[i]}};
    end
    return b;
  endfunction

  // A load forwards from an older store S1 while a store S2 between them has no address yet;
  // S2 then writes bytes the load read: a violation.
  task automatic stale_forward();
    mop_t g[$];
    int unsigned viol0 = n_viol_ev;
    g.push_back(mop_t
'{
                    is_store: 1'b1,
                    size: MEM_D,
                    addr: TbMemBase + 'h400,
                    data: 64'h1111_2222_3333_4444,
                    pc: 64'h148,
                    default: '0
                });
    g.push_back(mop_t
'{
                    is_store: 1'b1,
                    size: MEM_W,
                    addr: TbMemBase + 'h404,
                    data: 64'h5555_6666,
                    pc: 64'h14c,
                    default: '0
                });
    g.push_back(mop_t
'{is_store: 1'b0, size: MEM_D, addr: TbMemBase + 'h400, data: '0, pc: 64'h150, default: '0});
    allocate(g);
    issue(0, g[0]);
    repeat (3) @(negedge clk);
    issue(1, g[2]);
    repeat (10) @(negedge clk);
    check(obs[g[2].rob.idx].done && (obs[g[2].rob.idx].value == 64'h1111_2222_3333_4444),
          "stale forward: load did not forward from the older store");
    issue(0, g[1]);
    wait_done(g[1].rob, 40);
    repeat (4) @(negedge clk);
    check(obs[g[2].rob.idx].refetch, "stale forward: no refetch report");
    check((n_viol_ev - viol0) == 1, "stale forward: EV_ORDER_VIOLATION");
    retire(g, 2);
    $display("lsu-order: forward from an older store than the producer: report %0d",
             obs[g[2].rob.idx].refetch);
  endtask

  // Instruction addresses: every pair has its own, distinct in the SSIT index of both
  // configurations (bits [log2(SsitEntries):1], 64 entries at the least).

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    longint unsigned b;
    fails = 0;
    next_rob = '0;
    alloc.load_valid = '0;
    alloc.store_valid = '0;
    alloc.rob_id = '0;
    alloc.pc = '0;
    alloc.br_mask = '0;
    agu.valid = '0;
    agu.st_addr = 1'b1;
    agu.st_data = 1'b1;
    commit.valid = '0;
    commit.is_load = '0;
    commit.is_store = '0;
    commit.head_valid = 1'b0;
    commit.head_id = '0;
    flush.br_kill = 1'b0;
    flush.br_rob_id = '0;
    flush.kill_mask = '0;
    flush.resolve_mask = '0;
    flush.flush_all = 1'b0;
    rst = 1'b1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    // The predictor clears its table after reset (one entry a cycle) before it trains
    repeat (SsitEntries + 5) @(negedge clk);
    b = TbMemBase + 'h100;
    // Overlap shapes, each pair with its own PCs (no prediction)
    pair("exact SD/LD", MEM_D, b, MEM_D, b, 'h100, 'h104, 1, 0);
    pair("partial SW+4/LD", MEM_W, b + 'h14, MEM_D, b + 'h10, 'h108, 'h10c, 1, 0);
    pair("containing SD/LB+3", MEM_D, b + 'h20, MEM_B, b + 'h23, 'h110, 'h114, 1, 0);
    pair("contained SB+5/LD", MEM_B, b + 'h35, MEM_D, b + 'h30, 'h118, 'h11c, 1, 0);
    pair("sizes SH+2/LW", MEM_H, b + 'h42, MEM_W, b + 'h40, 'h120, 'h124, 1, 0);
    pair("sizes SW/LH+2", MEM_W, b + 'h50, MEM_H, b + 'h52, 'h128, 'h12c, 1, 0);
    pair("disjoint SW/LW+4", MEM_W, b + 'h60, MEM_W, b + 'h64, 'h130, 'h134, 0, 0);
    pair("other word SD/LD+8", MEM_D, b + 'h70, MEM_D, b + 'h78, 'h138, 'h13c, 0, 0);
    stale_forward();
    split_store("address before data", 1'b0, 'h158, 'h15c);
    split_store("data before address", 1'b1, 'h160, 'h164);
    // Store sets: the pair of PCs 0x140/0x144 violates once, then is predicted
    pair("learn: first", MEM_D, b + 'h80, MEM_D, b + 'h80, 'h140, 'h144, 1, 0);
    pair("learn: predicted", MEM_D, b + 'h88, MEM_D, b + 'h88, 'h140, 'h144, 0, 1);
    pair("learn: predicted again", MEM_W, b + 'h90, MEM_W, b + 'h90, 'h140, 'h144, 0, 1);
    // A load predicted dependent on a store to another address still waits for it, then
    // reads the cache (no overlap)
    pair("learn: other address", MEM_D, b + 'h98, MEM_D, b + 'ha0, 'h140, 'h144, 0, 1);
    // After the clear period (2^ClearLog cycles from reset, plus the table walk) the pair
    // speculates again
    while (now < ((1 << ClearLog) + SsitEntries + 10)) @(negedge clk);
    pair("cleared", MEM_D, b + 'hb0, MEM_D, b + 'hb0, 'h140, 'h144, 1, 0);
    pair("relearned", MEM_D, b + 'hb8, MEM_D, b + 'hb8, 'h140, 'h144, 0, 1);
    if (fails == 0) begin
      $display("PASS lsu-order LQ %0d SQ %0d: overlap shapes, stale forwarding, %s", LqEntries,
               SqEntries, "store address and data apart, store sets");
    end else begin
      $display("FAIL lsu-order: %0d checks failed", fails);
    end
    $finish;
  end

  initial begin
    #(longint'(Watchdog) * 10);
    $fatal(1, "FAIL lsu-order: watchdog after %0d cycles", Watchdog);
  end

endmodule
