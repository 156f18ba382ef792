// Test class of the top-level bench: reads the plusargs, loads the ELF (or generates a random
// program), builds and connects the agents, the monitor, the scoreboard and the watchdog,
// and runs until the store to tohost, a mismatch or the watchdog.
//
// Plusargs: +elf=<file> or +random_seed=<n> [+random_len=<n>] [+random_priv=1: the random
// privileged program, wh_rand_priv_program, with the interrupt scheduler], +boot=<stub ELF>,
// +grouping=on|off, +log=<commit log>, +axi_latency=<core cycles>, +axi_wr_latency=<n>,
// +axi_stall_pct=<n>, +axi_jitter=<n> (random extra latency per transaction, core cycles),
// +axi_interleave=0|1 (R beats of different IDs interleaved), +axi_order_check=0|1 (read of
// a line before its write's B response), +axi_slverr=<lo>:<hi>, +axi_decerr=<lo>:<hi>,
// +axi_wr_slverr=<lo>:<hi> (writes only) (hex), +hang_cycles=<n>,
// +max_cycles=<n>, +irq_<cause>_at=<cycle> (cause 1..11), +debug_test=<name> (a debugger
// sequence on the JTAG pins beside the program, wh_debug_tests), +jtag_port=<n> (the JTAG
// pins belong to a debugger on the remote_bitbang server at TCP port n; the run ends when it
// quits), +jtag_half_ps=<ps> (the debug agent's tck half period, 5000 by default),
// +reset_at=<cycle> (the bench resets the core once, at the first cycle from then on
// with an AXI transaction in flight; the memories are reloaded and the program runs again to
// completion; when the debug module's ndmreset_o rises the bench resets its side of the SoC
// the same way),
// +pmp_regions=<n> (the model's PMP entries instead of the configuration's: diagnosis only),
// +dtb=<file> (the device tree blob in the boot ROM window), +console=<file> (the console log,
// default console.log).
class wh_test;

  localparam int SeqGraceCycles = 50000;

  virtual wh_tb_axi_if axi_vif;
  virtual wh_tb_irq_if irq_vif;
  virtual wh_tb_trace_if trace_vif;
  virtual wh_tb_jtag_if jtag_vif;
  virtual wh_tb_etrace_if etrace_vif;  // set by the bench before configure()
  virtual wh_tb_perf_if perf_vif;  // set by the bench before configure()

  wh_platform_mem axi_mem;
  wh_platform_mem model_mem;
  wh_rv_model model;
  wh_program prog;
  wh_axi_slave axi;
  wh_irq_agent irq;
  wh_debug_agent dbg;
  wh_debug_seq seq;
  wh_rbb_agent rbb;
  int ndmresets;
  protected bit ndm_seen_reset;  // the power-on reset was seen
  protected bit ndm_armed;  // ... and released: ndmreset_o is watched
  protected int ndm_wait;  // cycles left to the restart after a rise of ndmreset_o
  protected bit ndm_hold;  // restarted, ndmreset_o still high
  bit started;  // the bench's static processes call the tick functions
  wh_commit_monitor mon;
  wh_etrace_checker etrace;
  wh_scoreboard sb;
  wh_counter_check ctr;
  wh_watchdog wd;
  wh_coverage cov;
  string elf_path;
  string boot_path;
  longint unsigned reset_at;
  bit restarted;
  string grouping = "on";
  string config_name = "vision-host";
  string reason;
  bit pass;
  wh_rand_priv_program priv_gen;  // the random privileged program, when one runs
  int random_seed;
  bit random_seed_set;  // the program is a generated stream
  // Share of a random stream's retirements that are loads, stores and AMOs, at least.
  localparam int unsigned MinRandomMemoryPercent = 25;

  function new(virtual wh_tb_axi_if axi_vif, virtual wh_tb_irq_if irq_vif,
               virtual wh_tb_trace_if trace_vif, virtual wh_tb_jtag_if jtag_vif);
    this.jtag_vif = jtag_vif;
    this.axi_vif = axi_vif;
    this.irq_vif = irq_vif;
    this.trace_vif = trace_vif;
    axi_mem = new(1'b1);
    model_mem = new(1'b0);
    axi_mem.peer = model_mem;
    axi_mem.irq_vif = irq_vif;
    model = new(model_mem);
    prog = new();
  endfunction

  protected function void range_arg(string name, ref bit [63:0] lo[$], ref bit [63:0] hi[$]);
    string v;
    bit [63:0] a;
    bit [63:0] b;
    if ($value$plusargs({name, "=%s"}, v) && $sscanf(v, "%h:%h", a, b) == 2) begin
      lo.push_back(a);
      hi.push_back(b);
    end
  endfunction

  // Loads the program and configures the agents; returns 0 with a reason on a setup error.
  function bit configure();
    string log_path;
    int priv_arg = 0;
    int seed;
    int len;
    int v;
    longint lv;
    string sv;
    void'($value$plusargs("boot=%s", boot_path));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("grouping=%s", grouping));
    void'($value$plusargs("random_priv=%d", priv_arg));
    if (priv_arg != 0 && $value$plusargs("random_seed=%d", seed)) begin
      bit [63:0] entry;
      // The stream's seed, spread over the generator's seed space.
      void'($urandom(seed * 32'h9E37_79B9 + 32'h7F4A_7C15));
      random_seed = seed;
      random_seed_set = 1'b1;
      priv_gen = new(axi_mem);
      priv_gen.require_pairs = grouping != "off";
      if ($value$plusargs("random_len=%d", len)) priv_gen.entries = len;
      entry = priv_gen.generate_program();
      $display("RANDOM-PRIV seed %0d %s", seed, priv_gen.describe());
      elf_path = $sformatf("random-priv-seed-%0d", seed);
      if (!prog.use_generated(
              elf_path, entry, priv_gen.TohostAddr, boot_path, grouping == "off", axi_mem, reason
          ))
        return 1'b0;
    end else if ($value$plusargs("random_seed=%d", seed)) begin
      wh_rand_program gen = new(axi_mem);
      bit [63:0] entry;
      void'($urandom(seed));
      random_seed_set = 1'b1;
      if ($value$plusargs("random_len=%d", len)) gen.n_instr = len;
      entry = gen.generate_program();
      elf_path = $sformatf("random-seed-%0d", seed);
      if (!prog.use_generated(
              elf_path, entry, gen.TohostAddr, boot_path, grouping == "off", axi_mem, reason
          ))
        return 1'b0;
    end else begin
      void'($value$plusargs("elf=%s", elf_path));
      if (!prog.load(elf_path, boot_path, grouping == "off", axi_mem, reason)) return 1'b0;
    end
    axi_mem.copy_to(model_mem);
    prog.model_mem = model_mem;
    axi_mem.tohost = prog.tohost;
    if (!$value$plusargs("console=%s", sv)) sv = "console.log";
    if (!wh_console::open(sv)) begin
      reason = {"cannot write ", sv};
      return 1'b0;
    end
    model.reset(prog.boot_addr);
    void'($value$plusargs("config=%s", config_name));
    wh_platform::configure_model(model.mmu, config_name);
    // Diagnosis of a core built without PMP only (make test never passes it).
    if ($value$plusargs("pmp_regions=%d", v)) model.csr.pmp_regions = v;
    axi = new(axi_vif, axi_mem);
    if ($value$plusargs("axi_latency=%d", v)) axi.read_latency = v;
    if ($value$plusargs("axi_wr_latency=%d", v)) axi.write_latency = v;
    if ($value$plusargs("axi_stall_pct=%d", v)) axi.stall_pct = v;
    if ($value$plusargs("axi_jitter=%d", v)) axi.latency_jitter = v;
    if ($value$plusargs("axi_interleave=%d", v)) axi.interleave = (v != 0);
    if ($value$plusargs("axi_order_check=%d", v)) axi.order_check = (v != 0);
    range_arg("axi_wr_slverr", axi.wr_slverr_lo, axi.wr_slverr_hi);
    range_arg("axi_slverr", axi.slverr_lo, axi.slverr_hi);
    range_arg("axi_decerr", axi.decerr_lo, axi.decerr_hi);
    // Error ranges the program declares itself.
    wh_error_inject::to_slave(prog.elf, axi);
    // Error ranges are access faults for the model too.
    foreach (axi.slverr_lo[i]) begin
      model.mmu.fault_lo.push_back(axi.slverr_lo[i]);
      model.mmu.fault_hi.push_back(axi.slverr_hi[i]);
    end
    foreach (axi.decerr_lo[i]) begin
      model.mmu.fault_lo.push_back(axi.decerr_lo[i]);
      model.mmu.fault_hi.push_back(axi.decerr_hi[i]);
    end
    // A failing beat fails its line's refill: every access to that line faults.
    foreach (axi.beat_slverr_lo[i]) begin
      model.mmu.fault_lo.push_back(axi.beat_slverr_lo[i] & ~64'h3f);
      model.mmu.fault_hi.push_back(axi.beat_slverr_hi[i] | 64'h3f);
    end
    wh_error_inject::malformed_to_model(prog.elf, model.mmu);
    irq = new(irq_vif);
    irq.dev.mailbox_addr = prog.mailbox;
    for (int c = 1; c < 12; c++) begin
      if ($value$plusargs($sformatf("irq_%0d_at=%%d", c), lv)) irq.raise_at[c] = lv;
    end
    dbg = new(jtag_vif);
    if ($value$plusargs("jtag_half_ps=%d", v)) dbg.jtag.half_ps = v;
    wh_debug_seq::declare_cover("DebugNdmresetAxiBusy");
    if ($value$plusargs("debug_test=%s", sv)) begin
      seq = wh_debug_tests::create(sv);
      if (seq == null) begin
        reason = {"unknown debug test ", sv};
        return 1'b0;
      end
      seq.setup(dbg, model, prog, axi_mem, model_mem);
    end
    if ($value$plusargs("jtag_port=%d", v)) begin
      rbb = new(jtag_vif, v);
      dbg.external_debugger = 1'b1;
    end
    mon = new(trace_vif);
    sb  = new(model, prog, mon.out);
    if (etrace_vif == null) begin
      reason = "no instruction trace port connected";
      return 1'b0;
    end
    etrace = new(etrace_vif, trace_vif, mon, model_mem);
    if (perf_vif == null) begin
      reason = "no performance-event vector connected";
      return 1'b0;
    end
    ctr = new(perf_vif, sb);
    sb.ctr = ctr;
    cov = new();
    sb.cov = cov;
    sb.irq = irq;
    sb.dbg = dbg;
    sb.irq_chk = new(irq);
    if (priv_gen != null) begin
      irq.dev.sched = new(random_seed, priv_gen.ack_addr());
      sb.priv_cov   = priv_gen.new_cover();
    end
    if ($value$plusargs("log=%s", log_path) && !sb.log.open(log_path)) begin
      reason = {"cannot write ", log_path};
      return 1'b0;
    end
    wd = new(mon);
    if ($value$plusargs("hang_cycles=%d", lv)) wd.hang_cycles = lv;
    if ($value$plusargs("max_cycles=%d", lv)) wd.max_cycles = lv;
    return 1'b1;
  endfunction

  // The per-cycle work of the agents, the monitor, the scoreboard and the watchdog runs in the
  // bench's static processes, which call the tick functions at the clock edges once `started`
  // is set: a class process that wakes every cycle costs the simulator far more than a
  // function call. start() starts the sequences that do wait on time.
  task start();
    axi.start();
    irq.start();
    started = 1'b1;
    jtag_power_on();
    if (seq != null) begin
      wh_debug_ndmreset_test nt;
      if ($cast(nt, seq)) nt.axi = axi;
      fork
        seq.run();
      join_none
    end
    if (rbb != null) begin
      fork
        rbb.run();
      join_none
    end
  endtask

  // Rising core clock edge: the trace of the cycle that ended, then the agents, then the
  // checks of the records it produced. Returns 1 once the run has reached its end.
  function bit tick_core();
    mon.tick();
    wd.tick();
    dbg.monitor_tick();
    irq.tick();
    tick_ndmreset();
    sb.drain();
    return sb.done || wd.fired || axi.errors > 0 || mon.errors > 0 || dbg.errors > 0 ||
        (rbb != null && rbb.quit) || sb.errors > 0 || (seq != null && seq.done && seq.errors > 0) ||
        etrace.errors > 0;
  endfunction

  // Falling core clock edge: the instruction-trace port, the event counts of the cycle, and the
  // interrupt levels of the next cycle onto the pins.
  function void tick_core_fall();
    etrace.tick();
    ctr.tick();
    irq.drive();
  endfunction

  // Rising AXI clock edge.
  function void tick_sys();
    axi.tick();
  endfunction

  // Falling AXI clock edge: the slave's outputs of the next cycle onto the pins.
  function void tick_sys_fall();
    axi.drive();
  endfunction

  // Ends the run once tick_core has returned 1 (the bench waits for that).
  task finish();
    // The program may end while the debug test finishes its last operation (the resume that
    // released it): it gets a bounded time to do so.
    for (
        int i = 0;
        i < SeqGraceCycles && seq != null && !seq.done && seq.errors == 0 && dbg.errors == 0;
        i++
    )
      @(posedge trace_vif.clk);
    // Let the monitor hand over what retired in the same cycle.
    repeat (2) @(posedge trace_vif.clk);
    sb.log.close();
    wh_console::close();
    pass = sb.done && sb.pass && !wd.fired && axi.errors == 0 && mon.errors == 0 && dbg.errors == 0;
    if (sb.done && etrace.errors == 0) void'(etrace.check_counters());
    pass = pass && etrace.errors == 0;
    // The counters are compared only for a program that passed (a mismatch ends checking).
    if (sb.done && sb.pass && ctr.errors == 0) void'(ctr.check());
    ctr.report_top_down();
    if (sb.done && sb.pass && ctr.errors == 0 && prog.elf != null)
      void'(ctr.check_program(prog.elf, model_mem, grouping == "off"));
    pass = pass && ctr.errors == 0;
    if (sb.done) reason = sb.reason;
    if (wd.fired && !sb.done) reason = wd.reason;
    if (axi.errors > 0) reason = {reason, " AXI protocol error"};
    if (mon.errors > 0) reason = {reason, " trace format error"};
    if (dbg.errors > 0) reason = {reason, " ", dbg.reason};
    if (seq != null && !seq.done) begin
      pass   = 1'b0;
      reason = {reason, " debug test ", seq.name, " did not finish"};
    end
    if (seq != null && seq.errors > 0) begin
      pass   = 1'b0;
      reason = {reason, " ", seq.reason};
    end
    // With a debugger on the remote_bitbang server the run ends when it quits.
    if (rbb != null && rbb.quit && !sb.done && !wd.fired) begin
      pass = sb.errors == 0 && axi.errors == 0 && mon.errors == 0 && dbg.errors == 0;
      reason = $sformatf("debugger quit after %0d requests, %0d retirements checked", rbb.requests,
                         sb.checked);
    end
    if (etrace.errors > 0) reason = {reason, " ", etrace.reason};
    if (ctr.errors > 0) reason = {reason, " ", ctr.reason};
    if (reset_at != 0 && !restarted) begin
      pass   = 1'b0;
      reason = {reason, " the run ended before the reset"};
    end
    // The mix of the checked retirements; a random stream must reach the memory system.
    $display("MIX retired=%0d loads=%0d stores=%0d amo=%0d memory=%.1f%%", ctr.retired, ctr.loads,
             ctr.stores, ctr.amos, ctr.memory_percent());
    if (random_seed_set && ctr.memory_percent() < real'(MinRandomMemoryPercent) && pass) begin
      pass = 1'b0;
      reason = $sformatf(
          "%s random stream: %.1f%% loads, stores and AMOs, below %0d%%",
          reason,
          ctr.memory_percent(),
          MinRandomMemoryPercent
      );
    end
    $display("IRQ-CHECK taken %0d longest wait %0d retirements (bound %0d)",
             sb.irq_chk.taken.sum(), sb.irq_chk.max_wait, wh_irq_checker::TakeBound);
    $display("SC-SPURIOUS %0d store-conditionals failed with the model's reservation held",
             model.sc_spurious);
    if (sb.priv_cov != null) begin
      string missing;
      if (!sb.priv_cov.check(missing) && pass) begin
        pass   = 1'b0;
        reason = {reason, " privileged cover points not hit:", missing};
      end
    end
    if (pass) check_cover();
  endtask

  // The JTAG pins at power-on, as a board holds them: trst_n low and tck running with tms high
  // (the TAP's reset either way) while the bench's reset is asserted, then idle; the debug
  // agent or the remote_bitbang server takes the pins from there.
  task jtag_power_on();
    dbg.jtag.idle_pins();
    jtag_vif.trst_n = 1'b0;
    wait (jtag_vif.rst === 1'b1);
    while (jtag_vif.rst !== 1'b0) begin
      #(dbg.jtag.half_ps);
      jtag_vif.tck = ~jtag_vif.tck;
    end
    jtag_vif.tck = 1'b0;
    #(dbg.jtag.half_ps);
    jtag_vif.trst_n = 1'b1;
  endtask

  // ndmreset_o: the rest of the SoC is reset with the hart; the test restarts the program two
  // cycles after it rose, and watches for the next rise once it has fallen. From random
  // initial state ndmreset_o holds a random value until the core's reset has reached the
  // debug module: it is watched only from the end of the power-on reset.
  function void tick_ndmreset();
    if (!ndm_armed) begin
      if (jtag_vif.rst === 1'b1) ndm_seen_reset = 1'b1;
      if (!ndm_seen_reset || jtag_vif.rst !== 1'b0) return;
      ndm_armed = 1'b1;
    end
    if (ndm_wait > 0) begin
      ndm_wait--;
      if (ndm_wait > 0) return;
      restart();
      ndm_hold = (jtag_vif.ndmreset === 1'b1);
    end else if (ndm_hold) begin
      ndm_hold = (jtag_vif.ndmreset === 1'b1);
    end else if (jtag_vif.rst === 1'b0 && jtag_vif.ndmreset === 1'b1) begin
      ndmresets++;
      if (axi.busy()) core_cover["DebugNdmresetAxiBusy"]++;
      $display("NDMRESET %0t asserted, AXI busy %0d", $time, axi.busy());
      ndm_wait = 2;
    end
  endfunction

  // Waits until the AXI slave has a transaction in flight (at most `limit` cycles).
  task wait_axi_busy(int limit);
    for (int i = 0; i < limit && !axi.busy(); i++) @(posedge trace_vif.clk);
  endtask

  // The core is in reset: reload both memories from the ELF, reset the model, the interrupt
  // devices and the AXI slave, and drop what the scoreboard has not checked yet.
  function void restart();
    string why;
    axi_mem.clear();
    model_mem.clear();
    if (!prog.load(elf_path, boot_path, grouping == "off", axi_mem, why)) begin
      sb.errors++;
      reason = why;
      return;
    end
    axi_mem.copy_to(model_mem);
    prog.model_mem = model_mem;
    axi_mem.uart   = new(1'b1);
    model_mem.uart = new(1'b0);
    model.reset(prog.boot_addr);
    axi.restart();
    irq.dev = new();
    irq.dev.mailbox_addr = prog.mailbox;
    sb.restart();
    etrace.restart();
    ctr.restart();
    mon.last_retire_cycle = mon.cycles;
    restarted = 1'b1;
  endfunction

  // A program names the cover points it exists to hit with symbols wh_cover_<point>
  // (REQUIRE_COVER in test_macros.h): each must have counted at least once, or at least the
  // symbol's value when above 1 (REQUIRE_COVER_N), points about pairs only with grouping on.
  // A corner program (corner_*) that names none fails, and so
  // does a program that requires points when the core has none bound.
  protected function void check_cover();
    int required = 0;
    if (prog.elf == null) return;
    foreach (wh_dv_pkg::core_cover[name]) begin
      if (prog.elf.symbol({"wh_cover_", name}) == 0) continue;
      required++;
      // With grouping off no pair forms: points about pairs and MOP pointers are required
      // in the grouping-on run only.
      if (grouping == "off" && (has_word(name, "Pair") || has_word(name, "Mop"))) continue;
      if (wh_dv_pkg::core_cover[name] == 0) begin
        pass   = 1'b0;
        reason = {reason, " cover point ", name, " not hit"};
      end else if (wh_dv_pkg::core_cover[name] < prog.elf.symbol({"wh_cover_", name})) begin
        longint unsigned need = prog.elf.symbol({"wh_cover_", name});
        pass = 1'b0;
        reason = {
          reason,
          $sformatf(
              " cover point %s hit %0d times, %0d required", name, wh_dv_pkg::core_cover[name], need
          )
        };
      end
    end
    if (wh_dv_pkg::core_cover.size() == 0 && prog.elf.symbol("wh_cover_required") != 0) begin
      pass   = 1'b0;
      reason = {reason, " no cover points bound into the core"};
    end
    if (required == 0 && is_corner_program(elf_path)) begin
      pass   = 1'b0;
      reason = {reason, " corner program names no cover point"};
    end
  endfunction

  static function bit has_word(string text, string word);
    for (int i = 0; i + word.len() <= text.len(); i++) begin
      if (text.substr(i, i + word.len() - 1) == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function bit is_corner_program(string path);
    return has_word(path, "corner_");
  endfunction

endclass
