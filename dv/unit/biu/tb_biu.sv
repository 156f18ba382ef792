// Unit bench of wh_biu: two client models against an AXI4 slave model on unrelated clocks.
// Plusargs: +core_ps=<core clock period> +sys_ps=<system clock period> +txn=<per client>
// +stream (line reads from one client, no backpressure, memory latency 100 core cycles from
// the AR handshake to the first beat; the read rate must be at least 4 bytes per core cycle).
// +reset_mid: both resets are raised together twice while traffic is in flight; afterwards
// the BIU must answer only new requests and run on correctly.
// +reset_core / +reset_sys: once the traffic is done and the BIU idle, only the core (or only
// the system) domain is reset; the asynchronous FIFOs must stay consistent (their checkers,
// no spurious AXI request, the slave's checks), then a core reset runs the traffic again.
// +same_line: one read and one write of a line may be in flight together, from either client,
// on eight lines (tb_biu_pkg): reads behind writes and writes behind reads of one line, in
// both orders; every read must see exactly the writes completed before it.
// +stray: once idle, the slave sends R beats and B responses with IDs not in flight: each
// must be dropped (no client sees it) and reported once as a protocol error naming its ID.
// +bad_last: some bursts to error lines lack RLAST on their last beat: the client must still
// see its last beat (with the error) and each such burst is one protocol error.
// +late_last, +early_last, +dup_b (tb_biu_pkg): the slave sends stale responses (a beat after
// a missing RLAST, the beats after an early RLAST, a second B) after the BIU has freed their
// ID and issued it again, before it accepts that new request: each stale response must be
// dropped and reported once as a protocol error, every request must get its own response,
// and no ID may be reused on AXI while in flight (the slave's check).
// Imprecise errors from the data cache (dcache_err_i) are injected during the traffic and
// must come out on bus_err_o unchanged; EV_BUS_ERROR counts every reported error.
// Checks: every byte read, every error flag, tags, beat counts, AXI attributes and ID use (in
// the models), write strobes within the lanes of each burst's address and size (AXI4), the
// final memory against the reference, and the BIU's beat counters.
module tb_biu;

  import wh_pkg::*;
  import tb_biu_pkg::*;

  localparam longint WatchdogCycles = 2_000_000;

  logic                clk;
  logic                rst;
  logic                sys_clk;
  logic                sys_rst;
  longint              core_ps;
  longint              sys_ps;
  int unsigned         num_txn;
  bit                  stream;
  logic        [  1:0] done;
  longint              first_ps         [2];
  longint              last_ps          [2];
  longint              bytes            [2];
  longint              perf_read_beats;
  longint              perf_write_beats;
  int unsigned         resets = 0;

  logic                axi_aw_valid;
  logic                axi_aw_ready;
  logic        [  2:0] axi_aw_id;
  logic        [ 39:0] axi_aw_addr;
  logic        [  7:0] axi_aw_len;
  logic        [  2:0] axi_aw_size;
  logic        [  1:0] axi_aw_burst;
  logic                axi_aw_lock;
  logic        [  3:0] axi_aw_cache;
  logic        [  2:0] axi_aw_prot;
  logic                axi_w_valid;
  logic                axi_w_ready;
  logic        [127:0] axi_w_data;
  logic        [ 15:0] axi_w_strb;
  logic                axi_w_last;
  logic                axi_b_valid;
  logic                axi_b_ready;
  logic        [  2:0] axi_b_id;
  logic        [  1:0] axi_b_resp;
  logic                axi_ar_valid;
  logic                axi_ar_ready;
  logic        [  2:0] axi_ar_id;
  logic        [ 39:0] axi_ar_addr;
  logic        [  7:0] axi_ar_len;
  logic        [  2:0] axi_ar_size;
  logic        [  1:0] axi_ar_burst;
  logic                axi_ar_lock;
  logic        [  3:0] axi_ar_cache;
  logic        [  2:0] axi_ar_prot;
  logic                axi_r_valid;
  logic                axi_r_ready;
  logic        [  2:0] axi_r_id;
  logic        [127:0] axi_r_data;
  logic        [  1:0] axi_r_resp;
  logic                axi_r_last;

  wh_mem_if icache_mem ();
  wh_mem_if dcache_mem ();
  wh_mem_if debug_mem ();  // the debug module's port, idle in this bench
  assign debug_mem.ar_valid = 1'b0;
  assign debug_mem.ar_addr = '0;
  assign debug_mem.ar_len = '0;
  assign debug_mem.ar_size = '0;
  assign debug_mem.ar_cacheable = 1'b0;
  assign debug_mem.ar_instr = 1'b0;
  assign debug_mem.ar_priv = 1'b0;
  assign debug_mem.ar_tag = '0;
  assign debug_mem.aw_valid = 1'b0;
  assign debug_mem.aw_addr = '0;
  assign debug_mem.aw_len = '0;
  assign debug_mem.aw_size = '0;
  assign debug_mem.aw_cacheable = 1'b0;
  assign debug_mem.aw_priv = 1'b0;
  assign debug_mem.aw_tag = '0;
  assign debug_mem.w_valid = 1'b0;
  assign debug_mem.w_data = '0;
  assign debug_mem.w_strb = '0;
  assign debug_mem.w_last = 1'b0;
  wh_perf_if perf ();
  wh_bus_err_if dc_err ();
  wh_bus_err_if bus_err ();
  // Runs whose protocol errors are counted exactly: no data-cache error may hold one back.
  bit          proto_faults;
  int unsigned n_dc_err_in;
  int unsigned n_dc_err_out;
  int unsigned n_proto_out;
  longint      perf_bus_errors;

  // Imprecise data-cache errors now and then while the traffic runs
  always @(posedge clk) begin
    if (rst) begin
      dc_err.valid <= 1'b0;
    end else begin
      dc_err.valid <= !(&done) && !proto_faults && ($urandom_range(999) == 0);
      dc_err.kind  <= BUS_ERR_WRITEBACK;
      dc_err.addr  <= paddr_t'({$urandom(), 6'd0});
      if (dc_err.valid) n_dc_err_in++;
    end
  end

  task automatic check_stray_report(paddr_t addr);
    bit [2:0] id;
    if (addr[3] ? (i_slave.stray_b_ids.size() == 0) : (i_slave.stray_r_ids.size() == 0)) begin
      fail($sformatf("protocol error at %h without a stray of its direction", addr));
      return;
    end
    id = addr[3] ? i_slave.stray_b_ids.pop_front() : i_slave.stray_r_ids.pop_front();
    if (addr != paddr_t'({addr[3], id})) begin
      fail($sformatf("protocol error at %h for the stray with ID %0d", addr, id));
    end
  endtask

  always @(posedge clk) begin
    if (!rst && bus_err.valid) begin
      if (dc_err.valid) begin
        if ((bus_err.kind != dc_err.kind) || (bus_err.addr != dc_err.addr)) begin
          fail("data-cache error not passed through unchanged");
        end
        n_dc_err_out++;
      end else if (bus_err.kind == BUS_ERR_PROTOCOL) begin
        n_proto_out++;
        // In the stray run every protocol error is a stray: its address field carries the
        // stray's AXI ID, with bit 3 set for a B response (strays of one direction are
        // reported in the order they were sent).
        if ($test$plusargs("stray")) check_stray_report(bus_err.addr);
      end else begin
        fail($sformatf("bus error %s without a source", bus_err.kind.name()));
      end
    end
    if (!rst) perf_bus_errors += longint'(perf.inc[EV_BUS_ERROR]);
  end

  wh_biu dut (
      .clk_i         (clk),
      .rst_i         (rst),
      .sys_clk_i     (sys_clk),
      .sys_rst_i     (sys_rst),
      .icache_i      (icache_mem),
      .dcache_i      (dcache_mem),
      .debug_i       (debug_mem),
      .dcache_err_i  (dc_err),
      .bus_err_o     (bus_err),
      .perf_o        (perf),
      .axi_aw_valid_o(axi_aw_valid),
      .axi_aw_ready_i(axi_aw_ready),
      .axi_aw_id_o   (axi_aw_id),
      .axi_aw_addr_o (axi_aw_addr),
      .axi_aw_len_o  (axi_aw_len),
      .axi_aw_size_o (axi_aw_size),
      .axi_aw_burst_o(axi_aw_burst),
      .axi_aw_lock_o (axi_aw_lock),
      .axi_aw_cache_o(axi_aw_cache),
      .axi_aw_prot_o (axi_aw_prot),
      .axi_w_valid_o (axi_w_valid),
      .axi_w_ready_i (axi_w_ready),
      .axi_w_data_o  (axi_w_data),
      .axi_w_strb_o  (axi_w_strb),
      .axi_w_last_o  (axi_w_last),
      .axi_b_valid_i (axi_b_valid),
      .axi_b_ready_o (axi_b_ready),
      .axi_b_id_i    (axi_b_id),
      .axi_b_resp_i  (axi_b_resp),
      .axi_ar_valid_o(axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready),
      .axi_ar_id_o   (axi_ar_id),
      .axi_ar_addr_o (axi_ar_addr),
      .axi_ar_len_o  (axi_ar_len),
      .axi_ar_size_o (axi_ar_size),
      .axi_ar_burst_o(axi_ar_burst),
      .axi_ar_lock_o (axi_ar_lock),
      .axi_ar_cache_o(axi_ar_cache),
      .axi_ar_prot_o (axi_ar_prot),
      .axi_r_valid_i (axi_r_valid),
      .axi_r_ready_o (axi_r_ready),
      .axi_r_id_i    (axi_r_id),
      .axi_r_data_i  (axi_r_data),
      .axi_r_resp_i  (axi_r_resp),
      .axi_r_last_i  (axi_r_last)
  );

  tb_biu_client #(
      .ClientId(0),
      .Instr   (1'b1)
  ) i_icache (
      .clk_i          (clk),
      .rst_i          (rst),
      .num_txn_i      (stream ? 0 : num_txn),
      .stream_i       (1'b0),
      .done_o         (done[0]),
      .first_beat_ps_o(first_ps[0]),
      .last_beat_ps_o (last_ps[0]),
      .stream_bytes_o (bytes[0]),
      .mem            (icache_mem)
  );

  tb_biu_client #(
      .ClientId(1),
      .Instr   (1'b0)
  ) i_dcache (
      .clk_i          (clk),
      .rst_i          (rst),
      .num_txn_i      (num_txn),
      .stream_i       (stream),
      .done_o         (done[1]),
      .first_beat_ps_o(first_ps[1]),
      .last_beat_ps_o (last_ps[1]),
      .stream_bytes_o (bytes[1]),
      .mem            (dcache_mem)
  );

  tb_biu_axi_slave i_slave (
      .clk_i       (sys_clk),
      .rst_i       (sys_rst),
      .stream_i    (stream),
      .latency_ps_i(100 * core_ps),
      .aw_valid_i  (axi_aw_valid),
      .aw_ready_o  (axi_aw_ready),
      .aw_id_i     (axi_aw_id),
      .aw_addr_i   (axi_aw_addr),
      .aw_len_i    (axi_aw_len),
      .aw_size_i   (axi_aw_size),
      .aw_burst_i  (axi_aw_burst),
      .aw_lock_i   (axi_aw_lock),
      .aw_cache_i  (axi_aw_cache),
      .aw_prot_i   (axi_aw_prot),
      .w_valid_i   (axi_w_valid),
      .w_ready_o   (axi_w_ready),
      .w_data_i    (axi_w_data),
      .w_strb_i    (axi_w_strb),
      .w_last_i    (axi_w_last),
      .b_valid_o   (axi_b_valid),
      .b_ready_i   (axi_b_ready),
      .b_id_o      (axi_b_id),
      .b_resp_o    (axi_b_resp),
      .ar_valid_i  (axi_ar_valid),
      .ar_ready_o  (axi_ar_ready),
      .ar_id_i     (axi_ar_id),
      .ar_addr_i   (axi_ar_addr),
      .ar_len_i    (axi_ar_len),
      .ar_size_i   (axi_ar_size),
      .ar_burst_i  (axi_ar_burst),
      .ar_lock_i   (axi_ar_lock),
      .ar_cache_i  (axi_ar_cache),
      .ar_prot_i   (axi_ar_prot),
      .r_valid_o   (axi_r_valid),
      .r_ready_i   (axi_r_ready),
      .r_id_o      (axi_r_id),
      .r_data_o    (axi_r_data),
      .r_resp_o    (axi_r_resp),
      .r_last_o    (axi_r_last)
  );

  tb_biu_axi_lanes i_lanes (
      .clk_i     (sys_clk),
      .rst_i     (sys_rst),
      .aw_valid_i(axi_aw_valid),
      .aw_ready_i(axi_aw_ready),
      .aw_addr_i (axi_aw_addr),
      .aw_size_i (axi_aw_size),
      .w_valid_i (axi_w_valid),
      .w_ready_i (axi_w_ready),
      .w_strb_i  (axi_w_strb),
      .w_last_i  (axi_w_last)
  );

  initial begin
    if (!$value$plusargs("core_ps=%d", core_ps)) core_ps = 2500;
    if (!$value$plusargs("sys_ps=%d", sys_ps)) sys_ps = 4000;
    if (!$value$plusargs("txn=%d", num_txn)) num_txn = 3000;
    stream = $test$plusargs("stream");
    same_line = $test$plusargs("same_line");
    late_last = $test$plusargs("late_last");
    early_last = $test$plusargs("early_last");
    dup_b = $test$plusargs("dup_b");
    proto_faults = $test$plusargs("bad_last") || late_last || early_last || dup_b;
    if (stream && !$value$plusargs("txn=%d", num_txn)) num_txn = 400;
  end

  initial begin
    clk = 1'b0;
    #1ps;
    forever #(core_ps * 1ps / 2) clk = !clk;
  end

  initial begin
    sys_clk = 1'b0;
    #(sys_ps * 1ps / 3);
    forever #(sys_ps * 1ps / 2) sys_clk = !sys_clk;
  end

  // Both resets together, held for several cycles of the slower clock; with +reset_mid again
  // twice under traffic.
  task automatic reset_both();
    rst = 1'b1;
    sys_rst = 1'b1;
    #(10 * (core_ps > sys_ps ? core_ps : sys_ps) * 1ps);
    i_slave.resync_reference();
    @(posedge clk);
    rst <= 1'b0;
    @(posedge sys_clk);
    sys_rst <= 1'b0;
  endtask

  // One domain alone, the other running
  task automatic reset_one(bit core);
    if (core) begin
      @(negedge clk);
      rst = 1'b1;
      repeat (10) @(posedge clk);
      rst <= 1'b0;
    end else begin
      @(negedge sys_clk);
      sys_rst = 1'b1;
      repeat (10) @(posedge sys_clk);
      sys_rst <= 1'b0;
    end
  endtask

  initial begin
    n_dc_err_in = 0;
    n_dc_err_out = 0;
    n_proto_out = 0;
    perf_bus_errors = 0;
    reset_both();
    if ($test$plusargs("reset_mid")) begin
      repeat (2) begin
        repeat (3000 + $urandom_range(2000)) @(posedge clk);
        @(negedge clk);
        resets++;
        reset_both();
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      perf_read_beats += longint'(perf.inc[EV_AXI_READ_BEAT]);
      perf_write_beats += longint'(perf.inc[EV_AXI_WRITE_BEAT]);
    end
  end

  initial begin
    longint cycles;
    perf_read_beats = 0;
    perf_write_beats = 0;
    cycles = 0;
    wait (!rst);
    while ((!(&done) || rst || resets < ($test$plusargs(
        "reset_mid"
    ) ? 2 : 0)) && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end
    // Stale responses still held back by the slave are sent once no request takes their ID.
    while (!i_slave.quiet() && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    if (proto_faults) begin
      if ((n_proto_out != i_slave.proto_sent) || (n_proto_out == 0)) begin
        fail($sformatf("%0d protocol errors for %0d sent", n_proto_out, i_slave.proto_sent));
      end
      if ((late_last || early_last || dup_b) && (i_slave.stale_in_window == 0)) begin
        fail("no stale response was sent while a request of its ID waited");
      end
      $display("tb_biu slave protocol errors: %0d sent, %0d reported; %0d faults in the window",
               i_slave.proto_sent, n_proto_out, i_slave.stale_in_window);
    end
    if ($test$plusargs("stray")) begin
      i_slave.send_strays(6);
      repeat (600) @(posedge clk);
      if (n_proto_out != 12) fail($sformatf("%0d protocol errors for 12 strays", n_proto_out));
      $display("tb_biu strays: %0d protocol errors reported", n_proto_out);
    end
    if ($test$plusargs("reset_core") || $test$plusargs("reset_sys")) begin
      reset_one($test$plusargs("reset_core"));
      repeat (300) @(posedge clk);
      if (axi_ar_valid || axi_aw_valid || axi_w_valid) fail("AXI request after a one-domain reset");
      // A core reset runs the clients again over the FIFOs left by the one-domain reset
      reset_one(1'b1);
      cycles = 0;
      while (!(&done) && cycles < WatchdogCycles) begin
        @(posedge clk);
        cycles++;
      end
      repeat (20) @(posedge clk);
      $display("tb_biu one-domain reset (%0s): traffic ran again", $test$plusargs("reset_core")
               ? "core" : "system");
    end
    i_slave.compare_memory();
    if (n_dc_err_in != n_dc_err_out) begin
      fail($sformatf("%0d data-cache errors in, %0d out", n_dc_err_in, n_dc_err_out));
    end
    if (perf_bus_errors != longint'(n_dc_err_out + n_proto_out)) begin
      fail($sformatf(
           "EV_BUS_ERROR counted %0d for %0d errors", perf_bus_errors, n_dc_err_out + n_proto_out));
    end
    if (!(&done)) fail($sformatf("watchdog: not done after %0d cycles", cycles));
    if (perf_read_beats != read_beats) begin
      fail($sformatf("EV_AXI_READ_BEAT counted %0d, clients saw %0d", perf_read_beats, read_beats));
    end
    if (perf_write_beats != write_beats) begin
      fail($sformatf(
           "EV_AXI_WRITE_BEAT counted %0d, clients sent %0d", perf_write_beats, write_beats));
    end
    if (stream) begin
      real rate;
      rate = real'(bytes[1]) * real'(core_ps) / real'(last_ps[1] - first_ps[1]);
      $display("tb_biu stream: %0d bytes, %0.2f bytes per core cycle", bytes[1], rate);
      if (rate < 4.0) fail($sformatf("stream rate %0.2f below 4 bytes per core cycle", rate));
    end else if (errors_seen == 0) begin
      fail("no injected error was seen");
    end
    if ($test$plusargs("reset_mid") && resets != 2) fail("resets under traffic not done");
    if (errors == 0) begin
      $display("PASS biu core %0d ps sys %0d ps %0s: %0d reads %0d writes %0d error responses",
               core_ps, sys_ps, stream ? "stream" : (resets > 0 ? "reset under traffic" : "random"),
               reads_done, writes_done, errors_seen);
      $finish;
    end else begin
      $display("FAIL biu core %0d ps sys %0d ps: %0d errors", core_ps, sys_ps, errors);
      $fatal(1);
    end
  end

endmodule
