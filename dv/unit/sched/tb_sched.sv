// Scheduler unit bench. Plays rename (dispatch), the execution units (port blocks, divider,
// CSR and load broadcasts, speculative load wakeups with hits and cancels) and the branch unit
// and ROB (br_kill with its kill mask, resolve masks, flush_all), and checks every cycle's issue
// and wakeup outputs against the reference model. Rename's part includes branch checkpoints and
// masks, and heads dispatched with tail_pending whose tails it attaches in the next cycle.
// Phases: a chain of dependent single ALU ops, a chain of pairs and six interleaved single-op
// chains (throughput measured, the third using the BRU port for ALU ops), random dependence
// graphs with kills, pending heads and port blocks, and a reset under traffic.
module tb;
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import sched_tb_pkg::*;

  localparam longint Watchdog = 2000;  // cycles without progress before a deadlock is declared

  logic clk = 1'b0;
  logic rst;

  wh_dispatch_if dispatch ();
  wh_issue_if issue ();
  wh_wakeup_if #(.N(4)) sched_wakeup ();
  wh_wakeup_if #(.N(1)) exec_wakeup ();
  wh_wakeup_if #(.N(2)) lsu_wakeup ();
  wh_spec_wakeup_if #(.N(2)) spec_wakeup ();
  wh_flush_if flush ();
  wh_commit_if commit ();
  wh_perf_if perf ();

  wh_sched dut (
      .clk_i        (clk),
      .rst_i        (rst),
      .dispatch_i   (dispatch),
      .issue_o      (issue),
      .wakeup_o     (sched_wakeup),
      .exec_wakeup_i(exec_wakeup),
      .lsu_wakeup_i (lsu_wakeup),
      .spec_wakeup_i(spec_wakeup),
      .commit_i     (commit),
      .flush_i      (flush),
      .perf_o       (perf)
  );

  always #5 clk = ~clk;

  sched_model m;
  sched_gen gen;
  int unsigned br_pct;
  int unsigned flush_pct;
  longint total_cycles;

  function automatic iq_dispatch_t garbage_entry();
    logic [$bits(iq_dispatch_t)-1:0] bits;
    for (int i = 0; i < $bits(iq_dispatch_t); i++) bits[i] = 1'($urandom);
    return iq_dispatch_t'(bits);
  endfunction

  // Inputs of this cycle: kill, port blocks, external wakeups, dispatch.
  task automatic drive_inputs(output sched_op slots[DecodeWidth], output bit br_kill,
                              output rob_id_t br_rob_id, output br_mask_t kill_mask,
                              output br_mask_t resolve_mask, output bit flush_all);
    wakeup_t exec_bus;
    wakeup_t [1:0] lsu_bus;
    wakeup_t [1:0] spec_bus;
    logic [1:0] cancel;
    bit ready = dispatch.ready;
    br_kill   = 1'b0;
    flush_all = 1'b0;
    br_rob_id = rob_id_t'($urandom);
    kill_mask = '0;
    if (flush_pct != 0 && ($urandom % 1000) < flush_pct) begin
      flush_all = 1'b1;
    end else if (br_pct != 0 && ($urandom % 1000) < br_pct) begin
      br_kill = m.pick_kill(kill_mask, br_rob_id);
    end
    resolve_mask       = m.pick_resolves(kill_mask, flush_all);
    flush.br_kill      = br_kill;
    flush.br_rob_id    = br_rob_id;
    flush.br_ckpt      = '0;
    flush.kill_mask    = kill_mask;
    flush.resolve_mask = resolve_mask;
    flush.flush_all    = flush_all;
    // Attaches of the heads dispatched with tail_pending in the last cycle.
    gen.make_attaches(br_kill, flush_all);
    for (int w = 0; w < DecodeWidth; w++) begin
      dispatch.attach_valid[w]     = gen.att_valid[w];
      dispatch.attach_tail[w]      = gen.att_tail[w];
      dispatch.attach_src_valid[w] = gen.att_src_valid[w];
      dispatch.attach_src_tag[w]   = gen.att_src_tag[w];
      dispatch.attach_src_ready[w] = gen.att_src_ready[w];
    end
    // ROB head: mostly a CSR op held in the queue (it may then select), else any identifier.
    begin
      sched_op c = m.any_csr();
      m.head_valid = ($urandom % 8) != 0;
      m.head_id = (c != null && ($urandom % 4) != 0) ? c.ent.head.rob_id : rob_id_t'($urandom);
    end
    commit.head_valid = m.head_valid;
    commit.head_id = m.head_id;
    commit.valid = '0;
    issue.port_block = m.unit_port_block();
    issue.div_busy = m.div_busy_now();
    m.ext_wakeups(exec_bus, lsu_bus);
    exec_wakeup.bus[0] = exec_bus;
    lsu_wakeup.bus     = lsu_bus;
    m.spec_wakeups(spec_bus, cancel);
    spec_wakeup.bus    = spec_bus;
    spec_wakeup.cancel = cancel;
    // The queue's ready depends only on its registered state: check it against the model.
    if (ready !== ((IqEntries - m.iq.size()) >= DecodeWidth)) begin
      m.error($sformatf("dispatch ready %0b with %0d entries held", ready, m.iq.size()));
    end
    gen.next_group(ready, slots);
    for (int w = 0; w < DecodeWidth; w++) begin
      if (slots[w] != null) begin
        dispatch.valid[w] = 1'b1;
        dispatch.entry[w] = slots[w].ent;
      end else begin
        // Without ready, a slot may show garbage with valid set: it must not be written.
        dispatch.valid[w] = !ready && (($urandom % 4) == 0);
        dispatch.entry[w] = garbage_entry();
      end
    end
  endtask

  task automatic step(input bit allow_reset);
    sched_op slots[DecodeWidth];
    bit br_kill;
    bit flush_all;
    rob_id_t br_rob_id;
    br_mask_t kill_mask;
    br_mask_t resolve_mask;
    exec_uop_t uops[NumPorts];
    exec_uop_t tails[3];
    wakeup_t own[OwnBuses];
    bit ready;
    @(posedge clk);
    #1;
    ready = dispatch.ready;
    drive_inputs(slots, br_kill, br_rob_id, kill_mask, resolve_mask, flush_all);
    #1;
    foreach (uops[p]) uops[p] = issue.uop[p];
    foreach (tails[k]) tails[k] = issue.tail[k];
    foreach (own[b]) own[b] = sched_wakeup.bus[b];
    m.check_outputs(issue.valid, uops, issue.is_pair, tails, issue.st_addr, issue.st_data, own,
                    br_kill, br_rob_id, kill_mask, resolve_mask, flush_all,
                    32'(perf.inc[EV_ISSUED]), 32'(perf.inc[EV_IQ_FULL]),
                    32'(perf.inc[EV_SCHED_REPLAY]), 32'(perf.inc[EV_MISP_RECOVERY]), ready);
    m.apply_kill(br_kill, br_rob_id, kill_mask, flush_all);
    m.select(issue.port_block);
    m.wakeup_steer();
    for (int w = 0; w < DecodeWidth; w++) begin
      if (gen.att_valid[w] && !br_kill && !flush_all) begin
        m.attach(gen.pend_prev[w], gen.att_tail[w], gen.att_src_valid[w], gen.att_src_tag[w],
                 gen.att_src_ready[w], w);
      end else if (gen.att_valid[w]) begin
        m.attach_dropped++;
      end
      gen.pend_prev[w] = null;
    end
    for (int w = 0; w < DecodeWidth; w++) begin
      if (slots[w] != null) begin
        bit written = ready && !m.mask_hits(slots[w].ent.head.br_mask, kill_mask, flush_all);
        m.dispatch(slots[w], written);
        if (written && slots[w].tail_pending) gen.pend_prev[w] = slots[w];
      end
    end
    m.apply_resolve(resolve_mask);
    m.end_cycle();
    total_cycles++;
  endtask

  // Runs until the generator is done and the model is idle; a deadlock check on issue progress.
  task automatic run_phase(string name);
    longint start = m.cycle;
    longint limit = 20 * longint'(gen.remaining) + 10000;
    while (gen.remaining > 0 || !m.idle()) begin
      step(1'b0);
      if (m.cycle - start > limit) begin
        m.error($sformatf("%s: not finished after %0d cycles", name, limit));
        break;
      end
      if (m.cycle - longint'(m.last_issue_cycle) > Watchdog && m.cycle - start > Watchdog) begin
        m.error($sformatf(
                "%s: no issue for %0d cycles with %0d entries held (deadlock)",
                name,
                Watchdog,
                m.iq.size()
                ));
        break;
      end
      if (m.errors > 20) break;
    end
  endtask

  // Reset for a few cycles; the model starts again from an empty queue.
  task automatic apply_reset(int unsigned cycles);
    rst = 1'b1;
    dispatch.valid = '0;
    dispatch.attach_valid = '0;
    flush.br_kill = 1'b0;
    flush.kill_mask = '0;
    flush.resolve_mask = '0;
    flush.flush_all = 1'b0;
    foreach (gen.pend_prev[w]) gen.pend_prev[w] = null;
    commit.head_valid = 1'b0;
    commit.head_id = '0;
    commit.valid = '0;
    issue.port_block = '0;
    issue.div_busy = 1'b0;
    exec_wakeup.bus = '0;
    lsu_wakeup.bus = '0;
    spec_wakeup.bus = '0;
    spec_wakeup.cancel = '0;
    repeat (cycles) @(posedge clk);
    #1;
    rst = 1'b0;
    m.reset();
    m.cycle = m.cycle + longint'(cycles);
    m.last_issue_cycle = 32'(m.cycle);
  endtask

  // Mean select interval along the chain, in cycles per entry; -1 when an interval differs
  // from `expect_interval`.
  // With `stride` interleaved chains, an op's predecessor is `stride` ops earlier.
  function automatic real chain_interval(longint expect_interval, output int unsigned bad,
                                         input int unsigned stride = 1);
    longint sum = 0;
    int n = int'(stride);
    bad = 0;
    for (int i = n; i < gen.chain.size(); i++) begin
      int j = i - n;
      longint d = gen.chain[i].sel_cycle - gen.chain[j].sel_cycle;
      sum += d;
      if (d != expect_interval) bad++;
    end
    return real'(sum) / real'(gen.chain.size() - n);
  endfunction

  // Instructions per cycle per chain over the chain phase (a pair counts two), from the first
  // select to the last.
  function automatic real mix_chain_rate();
    longint first = gen.chain[0].sel_cycle;
    longint last = gen.chain[0].sel_cycle;
    int unsigned instrs = 0;
    foreach (gen.chain[i]) begin
      if (gen.chain[i].sel_cycle < first) first = gen.chain[i].sel_cycle;
      if (gen.chain[i].sel_cycle > last) last = gen.chain[i].sel_cycle;
      instrs += gen.chain[i].ent.is_pair ? 2 : 1;
    end
    return real'(instrs) / real'(last - first + 1) / real'(gen.chains);
  endfunction

  // Selects per cycle over the chain phase, from the first to the last select.
  function automatic real chain_rate();
    longint first = gen.chain[0].sel_cycle;
    longint last = gen.chain[0].sel_cycle;
    foreach (gen.chain[i]) begin
      if (gen.chain[i].sel_cycle < first) first = gen.chain[i].sel_cycle;
      if (gen.chain[i].sel_cycle > last) last = gen.chain[i].sel_cycle;
    end
    return real'(gen.chain.size()) / real'(last - first + 1);
  endfunction

  initial begin
    real alu_interval;
    real pair_interval;
    int unsigned bad_alu;
    int unsigned bad_pair;
    real chains_interval;
    real chains_rate;
    real mix_rate;
    real pairs_rate;
    int unsigned bad_chains;
    int unsigned seed;
    string cfg_name;
    seed = 1;
    cfg_name = (IqEntries == 48) ? "vision-host" : "bringup-min";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    m = new();
    gen = new(m);
    br_pct = 0;
    flush_pct = 0;
    apply_reset(4);

    // Chain of dependent single ALU ops: one select every two cycles.
    gen.disp_pct = 100;
    gen.start(sched_gen::ModeChainAlu, 200);
    run_phase("alu chain");
    alu_interval = chain_interval(2, bad_alu);
    if (bad_alu != 0) m.error($sformatf("alu chain: %0d intervals not 2 cycles", bad_alu));

    // Chain of pairs: one pair (two instructions) every two cycles.
    gen.start(sched_gen::ModeChainPair, 200);
    run_phase("pair chain");
    pair_interval = chain_interval(2, bad_pair);
    if (bad_pair != 0) m.error($sformatf("pair chain: %0d intervals not 2 cycles", bad_pair));

    // Six interleaved chains of single ALU ops: the BRU port takes the third op of a cycle
    // when no branch requests, so three ports carry up to three selects a cycle.
    gen.start(sched_gen::ModeChainsAlu, 1200, 6);
    run_phase("six chains");
    chains_interval = chain_interval(2, bad_chains, 6);
    chains_rate = chain_rate();
    if (DecodeWidth == 4 && chains_rate < 2.9) begin
      m.error($sformatf(
              "six chains: %0.2f selects a cycle, fewer than three ports give", chains_rate));
    end

    // Interleaved chains of pairs formed across rename groups and single ops (per chain: a
    // pair, then a single op that uses the pair's result, then a pair that uses the single's):
    // with pairs on the lanes and singles on BRU a chain advances three instructions every four
    // cycles; the target is at least 0.7 instructions per cycle per chain.
    gen.start(sched_gen::ModeChainsMix, 1200, DecodeWidth);
    run_phase("mixed chains");
    mix_rate = mix_chain_rate();
    if (DecodeWidth == 4 && mix_rate < 0.7) begin
      m.error($sformatf("mixed chains: %0.3f instructions per cycle per chain, below 0.7", mix_rate
              ));
    end

    // Four interleaved chains of pairs: ALU0, ALU1 and BRU each take a pair every two cycles
    // (the port sequences the tail in the next one), so the four chains share three pairs
    // every two cycles, at most 0.75 instructions per cycle per chain; the target is at least
    // 0.7.
    gen.start(sched_gen::ModeChainsPair, 1200, DecodeWidth);
    run_phase("pair chains");
    pairs_rate = mix_chain_rate();
    if (DecodeWidth == 4 && pairs_rate < 0.7) begin
      m.error($sformatf("pair chains: %0.3f instructions per cycle per chain, below 0.7", pairs_rate
              ));
    end

    // Random dependence graphs: full queue, port blocks, misses.
    m.block_pct = 5;
    gen.disp_pct = 90;
    gen.pending_pct = 20;
    gen.start(sched_gen::ModeRandom, 6000);
    run_phase("random");

    // Random with kills and flushes, sparser dispatch.
    br_pct = 15;
    flush_pct = 3;
    gen.disp_pct = 60;
    gen.start(sched_gen::ModeRandom, 12000);
    run_phase("random kills");

    // Reset under traffic, then traffic again.
    gen.start(sched_gen::ModeRandom, 300);
    repeat (150) step(1'b0);
    apply_reset(3);
    gen.start(sched_gen::ModeRandom, 3000);
    run_phase("after reset");

    if (m.bru_alu_selects == 0) m.error("no single ALU op was selected on the BRU port");
    if (m.attached == 0 || m.pend_single == 0 || m.attach_dropped == 0) begin
      m.error($sformatf(
              "attach: %0d tails attached, %0d heads left single, %0d dropped by kills",
              m.attached,
              m.pend_single,
              m.attach_dropped
              ));
    end
    if (m.resolved_bits == 0 || m.mask_kills_multi == 0) begin
      m.error($sformatf(
              "masks: %0d checkpoints resolved, %0d kills of several branches",
              m.resolved_bits,
              m.mask_kills_multi
              ));
    end
    if (m.recov_ends == 0) m.error("no mispredict recovery ended in a correct-path issue");
    if (m.mul_during_div == 0) m.error("no MDU op was selected while the divider was busy");
    $display("sched: %0d CSR ops selected at the ROB head, %0d cycles one was held by a multiply",
             m.csr_at_head, m.csr_held_mul);
    if (m.csr_at_head == 0 || m.csr_held_mul == 0) begin
      m.error($sformatf(
              "CSR ops: %0d selected at the head, %0d cycles held by a multiply",
              m.csr_at_head,
              m.csr_held_mul
              ));
    end
    if (m.split_apart == 0 || m.split_whole == 0) begin
      m.error($sformatf(
              "store parts: %0d issued apart, %0d whole (both needed)", m.split_apart, m.split_whole
              ));
    end

    // The speculative paths must have been exercised: consumers issued in a load shadow that
    // hit, squashed ones, and squashed pairs.
    if (m.spec_issued == 0 || m.squashed == 0 || m.squashed_pairs == 0) begin
      m.error($sformatf(
              "speculation not exercised: %0d shadow issues, %0d squashed (%0d pairs)",
              m.spec_issued,
              m.squashed,
              m.squashed_pairs
              ));
    end

    if (m.errors == 0) begin
      string msg;
      msg = $sformatf("PASS sched %s: %0d entries dispatched, %0d issued, ", cfg_name, m.dispatched,
                      m.issued);
      msg = {
        msg,
        $sformatf(
            "%0d killed (%0d br_kill, %0d flush_all), %0d cycles; ",
            m.killed_ops,
            m.kills,
            m.flushes,
            total_cycles
        )
      };
      msg = {
        msg,
        $sformatf(
            "alu chain %0.2f cycles/op, pair chain %0.2f cycles/pair; ", alu_interval, pair_interval
        )
      };
      msg = {
        msg,
        $sformatf(
            "six chains %0.2f cycles/op per chain, %0.2f selects/cycle; %0s%0d ALU ops on BRU; %0s",
            chains_interval,
            chains_rate,
            $sformatf(
                "mixed chains %0.3f, pair chains %0.3f instructions/cycle per chain; ",
                mix_rate,
                pairs_rate
            ),
            m.bru_alu_selects,
            $sformatf(
                "%0d MDU ops during a divide; ", m.mul_during_div
            )
        )
      };
      msg = {
        msg,
        $sformatf(
            "%0d stores issued in two parts, %0d whole; %0d issued in a load shadow, %0s",
            m.split_apart,
            m.split_whole,
            m.spec_issued,
            $sformatf(
                "%0d squashed (%0d pairs); %0d recovery intervals ended, %0d cycles; %0s",
                m.squashed,
                m.squashed_pairs,
                m.recov_ends,
                m.recov_cycles,
                $sformatf(
                    "%0d tails attached, %0d pending heads left single, %0d attaches dropped; %0s",
                    m.attached,
                    m.pend_single,
                    m.attach_dropped,
                    $sformatf(
                        "%0d checkpoints resolved, %0d kills of several branches",
                        m.resolved_bits,
                        m.mask_kills_multi
                    )
                )
            )
        )
      };
      $display("%s", msg);
      $finish;
    end else begin
      $display("FAIL sched %s: %0d errors; first: %s", cfg_name, m.errors, m.first_error);
      $fatal(1, "scheduler bench failed");
    end
  end

  // Overall cycle watchdog.
  initial begin
    string msg;
    #(10 * 400000);
    msg = $sformatf("FAIL sched: cycle limit reached (held %0d, to dispatch %0d, ", m.iq.size(),
                    gen.remaining);
    msg = {
      msg,
      $sformatf(
          "free tags %0d, window %0d, pending broadcasts %0d/%0d)",
          m.free_tags.size(),
          m.window(),
          m.own_bc.size(),
          m.ext_bc.size()
      )
    };
    $display("%s", msg);
    $fatal(1, "cycle limit");
  end
endmodule
