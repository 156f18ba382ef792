// Unit bench of the JTAG debug transport module (wh_dtm) and its resets (RISC-V External
// Debug Support 0.13.2, "Debug Transport Module"; IEEE 1149.1): the JTAG state is reset by
// TRST or the TAP's own Test-Logic-Reset only, never by the core's reset. The bench drives
// the JTAG pins and answers DMI requests from a register array of its own (one request at a
// time, after a random delay; none during the core's reset). Sequence: power-up from random
// initial state with TRST low, the core's reset and tck stopped (tdo and its enable 0 through
// the resets and 400 core cycles after); IDCODE after Test-Logic-Reset and by instruction;
// dtmcs; DMI writes and reads; the core reset with the dmi instruction selected and with a
// read done: the TAP keeps its state and IR; a read whose Update-DR comes just before the
// core's reset, one the debug module has taken when it comes, a write scanned during it and
// one just after it, a read whose response is crossing when it comes: op 0 only with the
// access performed and its data, otherwise a failure (op 2 or 3) kept until dmireset, after
// which the retried access succeeds; TRST in Shift-DR with tck stopped turns the tdo enable
// off at once, and a TRST pulse resets the IR to IDCODE. The tdo enable is checked at every
// rising edge of tck against the states the bench drives (1 in Shift-IR and Shift-DR only).
// Expected values come from the specification's register layouts and the bench's own array.
`timescale 1ns / 1ps
module tb_dtm;
  import wh_dbg_pkg::*;

  localparam logic [31:0] Idcode = 32'h1e5c_a0c1;
  localparam int unsigned DmiBits = 7 + 32 + 2;
  localparam realtime ClkHalf = 1.25;  // 400 MHz
  localparam realtime TckHalf = 18.5;  // 27 MHz, unrelated to the core clock
  localparam int unsigned Watchdog = 2_000_000;

  logic        clk;
  // Power-up: the resets inactive from time zero; tck stopped high (IEEE 1149.1 lets it stop
  // at either level) until the bench lowers it to start it.
  logic        rst = 1'b0;
  logic        tck = 1'b1;
  logic        tms;
  logic        tdi;
  logic        trst_n = 1'b1;
  logic        tdo;
  logic        tdo_oe;
  int unsigned errors;
  bit          in_shift;  // the bench has the TAP in Shift-IR or Shift-DR
  bit          in_update;  // the next rising edge of tck leaves Update-DR
  bit          tck_stopped;  // tdo and its enable must stay 0 (TRST or after power-up)
  int unsigned tdo_bad_cycles;

  // Where a read meets the core's reset (read_across_core_reset).
  typedef enum {
    AtUpdate,
    AtRequest,
    AtResponse
  } reset_point_e;

  wh_dmi_if dmi ();

  wh_dtm #(
      .JtagIdcode(Idcode)
  ) dut (
      .clk_i   (clk),
      .rst_i   (rst),
      .tck_i   (tck),
      .tms_i   (tms),
      .tdi_i   (tdi),
      .trst_ni (trst_n),
      .tdo_o   (tdo),
      .tdo_oe_o(tdo_oe),
      .dmi_o   (dmi.master)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    #(Watchdog * 1ns);
    $display("FAIL dtm: watchdog");
    $fatal(1);
  end

  // ---------------------------------------------------------------------------------------
  // DMI responder: registers of its own, one response per request after 0 to 7 cycles
  // ---------------------------------------------------------------------------------------
  logic        [31:0] dm_regs      [128];
  int unsigned        reads_seen;
  int unsigned        writes_seen;
  logic               resp_pending;
  int unsigned        resp_delay;

  assign dmi.req_ready = !resp_pending && !rst;

  always @(posedge clk) begin
    if (rst) begin
      resp_pending   <= 1'b0;
      dmi.resp_valid <= 1'b0;
    end else begin
      if (dmi.resp_valid && dmi.resp_ready) begin
        dmi.resp_valid <= 1'b0;
        resp_pending   <= 1'b0;
      end
      if (dmi.req_valid && dmi.req_ready) begin
        resp_pending <= 1'b1;
        resp_delay <= $urandom_range(7);
        dmi.resp_op <= DmiRespSuccess;
        dmi.resp_data <= (dmi.req_op == DmiOpRead) ? dm_regs[dmi.req_addr] : 32'h0;
        if (dmi.req_op == DmiOpWrite) begin
          dm_regs[dmi.req_addr] <= dmi.req_data;
          writes_seen <= writes_seen + 1;
        end
        if (dmi.req_op == DmiOpRead) reads_seen <= reads_seen + 1;
      end
      if (resp_pending && !dmi.resp_valid) begin
        if (resp_delay == 0) dmi.resp_valid <= 1'b1;
        else resp_delay <= resp_delay - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // JTAG driver: tms and tdi change on the falling edge, tdo is sampled on the rising edge
  // ---------------------------------------------------------------------------------------
  task automatic tck_cycle(input logic tms_v, input logic tdi_v, output logic tdo_v);
    tms = tms_v;
    tdi = tdi_v;
    #(TckHalf) tck = 1'b1;
    tdo_v = tdo;
    check(tdo_oe === in_shift, $sformatf(
          "tdo_oe %b at a rising edge of tck, expected %b", tdo_oe, in_shift));
    #(TckHalf) tck = 1'b0;
  endtask

  task automatic tck_idle(int unsigned n);
    logic unused;
    for (int unsigned i = 0; i < n; i++) tck_cycle(1'b0, 1'b0, unused);
  endtask

  // From Run-Test/Idle through a scan of `len` bits back to Run-Test/Idle.
  task automatic scan(input bit ir_scan, input int unsigned len, input logic [63:0] din,
                      output logic [63:0] dout);
    logic b;
    dout = '0;
    tck_cycle(1'b1, 1'b0, b);  // Select-DR-Scan
    if (ir_scan) tck_cycle(1'b1, 1'b0, b);  // Select-IR-Scan
    tck_cycle(1'b0, 1'b0, b);  // Capture
    tck_cycle(1'b0, 1'b0, b);  // Shift
    in_shift = 1'b1;
    for (int unsigned i = 0; i < len; i++) begin
      tck_cycle(i == len - 1, din[i], b);  // the last bit leaves to Exit1
      dout[i] = b;
    end
    in_shift = 1'b0;
    tck_cycle(1'b1, 1'b0, b);  // Update
    in_update = !ir_scan;
    tck_cycle(1'b0, 1'b0, b);  // Run-Test/Idle
    in_update = 1'b0;
  endtask

  task automatic select_ir(logic [4:0] ir);
    logic [63:0] unused;
    scan(1'b1, JtagIrWidth, 64'(ir), unused);
  endtask

  task automatic check(bit ok, string msg);
    if (!ok) begin
      errors++;
      $display("ERROR dtm: %s", msg);
    end
  endtask

  task automatic check_idcode(string when);
    logic [63:0] v;
    select_ir(IrIdcode);
    scan(1'b0, 32, 64'h0, v);
    check(v[31:0] == Idcode, $sformatf("IDCODE 0x%h %s, expected 0x%h", v[31:0], when, Idcode));
  endtask

  task automatic check_dtmcs(string when);
    logic [63:0] v;
    select_ir(IrDtmcs);
    scan(1'b0, 32, 64'h0, v);
    check(v[3:0] == 4'd1 && v[9:4] == 6'd7 && v[11:10] == 2'd0, $sformatf(
          "dtmcs 0x%h %s: version, abits or dmistat wrong", v[31:0], when));
  endtask

  // One dmi scan (the dmi instruction selected): sends {addr, data, op}, returns the capture.
  task automatic dmi_scan(logic [6:0] addr, logic [31:0] data, logic [1:0] op,
                          output logic [63:0] cap);
    scan(1'b0, DmiBits, 64'({addr, data, op}), cap);
    tck_idle(8);
  endtask

  // A read whose answer the next scan captures; retried while the capture says busy.
  task automatic dmi_read(logic [6:0] addr, output logic [31:0] data, input string when);
    logic [63:0] cap;
    dmi_scan(addr, 32'h0, DmiOpRead, cap);
    dmi_scan(7'h0, 32'h0, DmiOpNop, cap);
    check(cap[1:0] == DmiRespSuccess, $sformatf("dmi read of 0x%h %s: op %0d", addr, when, cap[1:0]
          ));
    data = cap[33:2];
  endtask

  task automatic dmi_write(logic [6:0] addr, logic [31:0] data, string when);
    logic [63:0] cap;
    dmi_scan(addr, data, DmiOpWrite, cap);
    dmi_scan(7'h0, 32'h0, DmiOpNop, cap);
    check(cap[1:0] == DmiRespSuccess, $sformatf("dmi write of 0x%h %s: op %0d", addr, when, cap[1:0]
          ));
  endtask

  // The core reset for `cycles` core cycles while tck keeps running in Run-Test/Idle.
  task automatic core_reset(int unsigned cycles);
    fork
      begin
        @(posedge clk);
        core_reset_pulse(cycles);
      end
      tck_idle(4 + cycles / 8);
    join
    tck_idle(8);
  endtask

  // The core's reset from this core clock edge for `cycles` core cycles.
  task automatic core_reset_pulse(int unsigned cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  // A dmi read of `addr` that must succeed with `expected`.
  task automatic dmi_read_check(logic [6:0] addr, logic [31:0] expected, string when);
    logic [31:0] v;
    dmi_read(addr, v, when);
    check(v == expected, $sformatf(
          "dmi read of 0x%h %s: 0x%h, expected 0x%h", addr, when, v, expected));
  endtask

  // dtmcs.dmireset, then the dmi instruction again.
  task automatic dmireset_dmi();
    logic [63:0] unused;
    select_ir(IrDtmcs);
    scan(1'b0, 32, 64'(32'h1 << DtmcsDmireset), unused);
    select_ir(IrDmi);
  endtask

  // `cap` is the capture after an access that was not performed: it must say failed (2) or
  // busy (3), and the status stays until dmireset: the next scans capture it again, a read
  // sent meanwhile is ignored and dtmcs.dmistat shows it. dmireset then clears it.
  task automatic expect_sticky_failure(logic [63:0] cap, string when);
    logic        [ 1:0] op;
    logic        [63:0] v;
    int unsigned        reads_before;
    op = cap[1:0];
    check(op inside {DmiRespFailed, DmiRespBusy}, $sformatf(
          "dmi %s: op %0d with data 0x%h, expected a failure (op 2 or 3)", when, op, cap[33:2]));
    reads_before = reads_seen;
    dmi_scan(7'h04, 32'h0, DmiOpRead, v);
    check(v[1:0] == op, $sformatf("dmi %s: op %0d on the next scan, expected %0d", when, v[1:0], op
          ));
    dmi_scan(7'h0, 32'h0, DmiOpNop, v);
    check(v[1:0] == op, $sformatf(
          "dmi %s: op %0d after a read sent while the error was set, expected %0d", when, v[1:0], op
          ));
    check(reads_seen == reads_before, $sformatf(
          "dmi %s: a read sent while the error was set reached the debug module", when));
    select_ir(IrDtmcs);
    scan(1'b0, 32, 64'h0, v);
    check(v[11:10] == op, $sformatf("dmi %s: dtmcs.dmistat %0d, expected %0d", when, v[11:10], op));
    dmireset_dmi();
    check_dtmcs($sformatf("after dmireset (%s)", when));
    select_ir(IrDmi);
  endtask

  // A read of data0 with the core's reset (40 core cycles, ended before the next scan) rising
  // on the first core clock edge after the rising edge of tck that leaves Update-DR
  // (AtUpdate: the request has not crossed yet), on the edge where the debug module takes the
  // request (AtRequest: its response is lost with the reset) or on the edge of its response
  // (AtResponse: the response is crossing to tck). The first two must fail; the last may
  // give op 0 with the data.
  task automatic read_across_core_reset(reset_point_e at, logic [31:0] expected, string when);
    logic        [63:0] cap;
    int unsigned        reads_before;
    reads_before = reads_seen;
    fork
      dmi_scan(7'h04, 32'h0, DmiOpRead, cap);
      begin
        unique case (at)
          AtUpdate: begin
            wait (in_update);
            @(posedge tck);
            @(posedge clk);
          end
          AtRequest: @(posedge clk iff (dmi.req_valid && dmi.req_ready));
          default:   @(posedge clk iff (dmi.resp_valid && dmi.resp_ready));
        endcase
        core_reset_pulse(40);
      end
    join
    dmi_scan(7'h0, 32'h0, DmiOpNop, cap);
    if (at == AtResponse) begin
      expect_done_or_failure(cap, reads_seen == reads_before + 1, 1'b1, expected, when);
    end else begin
      expect_sticky_failure(cap, when);
    end
    dmi_read_check(7'h04, expected, $sformatf("after the %s", when));
  endtask

  // A write of data0 scanned (Update-DR included) while the core's reset is asserted; the
  // reset ends before the next scan. The write must not land later either.
  task automatic write_during_core_reset(logic [31:0] value);
    logic        [63:0] cap;
    int unsigned        writes_before;
    writes_before = writes_seen;
    @(posedge clk);
    rst <= 1'b1;
    dmi_scan(7'h04, value, DmiOpWrite, cap);
    @(posedge clk);
    rst <= 1'b0;
    tck_idle(8);
    dmi_scan(7'h0, 32'h0, DmiOpNop, cap);
    expect_sticky_failure(cap, "write of data0 scanned during the core's reset");
    check(writes_seen == writes_before, $sformatf(
          "the write scanned during the core's reset reached the debug module (%0d writes)",
          writes_seen - writes_before
          ));
    dmi_write(7'h04, value, "retried after dmireset");
    check(writes_seen == writes_before + 1, $sformatf(
          "%0d writes reached the debug module for the retried one", writes_seen - writes_before));
    dmi_read_check(7'h04, value, "after the retried write");
  endtask

  // After an access across a reset: op 0 only with the access performed (`done`) and, for a
  // read, its data; otherwise the failure of expect_sticky_failure.
  task automatic expect_done_or_failure(logic [63:0] cap, bit done, bit is_read, logic [31:0] data,
                                        string when);
    $display("NOTE dtm: %s: op %0d, performed %0d", when, cap[1:0], done);
    if (cap[1:0] == DmiRespSuccess) begin
      check(done, $sformatf("dmi %s: op 0, but the debug module did not perform it", when));
      check(!is_read || (cap[33:2] == data), $sformatf(
            "dmi %s: op 0 with data 0x%h, expected 0x%h", when, cap[33:2], data));
    end else begin
      expect_sticky_failure(cap, when);
    end
  endtask

  // A write of data1 whose Update-DR comes one to two core cycles after the core's reset ends.
  task automatic write_just_after_core_reset(logic [31:0] value);
    logic        [63:0] cap;
    int unsigned        writes_before;
    writes_before = writes_seen;
    @(posedge clk);
    rst <= 1'b1;
    fork
      dmi_scan(7'h05, value, DmiOpWrite, cap);
      begin
        wait (in_update);
        #(TckHalf - 4 * ClkHalf);
        @(posedge clk);
        rst <= 1'b0;
      end
    join
    dmi_scan(7'h0, 32'h0, DmiOpNop, cap);
    expect_done_or_failure(cap, writes_seen == writes_before + 1, 1'b0, value,
                           "write of data1 sent just after the core's reset");
    if (cap[1:0] != DmiRespSuccess) dmi_write(7'h05, value, "retried after dmireset");
    dmi_read_check(7'h05, value, "after a write sent just after the core's reset");
  endtask

  // TRST while the TAP is in Shift-DR (tdo driven) and tck is stopped: the tdo enable must
  // fall at once and stay 0 for 400 core cycles with TRST asserted and 400 after its release,
  // tck still stopped. The TAP is then clocked into Run-Test/Idle.
  task automatic trst_in_shift_dr();
    logic b;
    select_ir(IrIdcode);
    tck_cycle(1'b1, 1'b0, b);  // Select-DR-Scan
    tck_cycle(1'b0, 1'b0, b);  // Capture-DR
    tck_cycle(1'b0, 1'b0, b);  // Shift-DR
    in_shift = 1'b1;
    tck_cycle(1'b0, 1'b0, b);  // stays in Shift-DR; tck stops low after its falling edge
    check(tdo_oe === 1'b1, $sformatf("tdo_oe %b in Shift-DR", tdo_oe));
    trst_n = 1'b0;
    #(ClkHalf / 2);
    check(tdo_oe === 1'b0, $sformatf("tdo_oe %b just after TRST in Shift-DR, tck stopped", tdo_oe));
    tck_stopped = 1'b1;
    repeat (400) @(posedge clk);
    trst_n = 1'b1;
    repeat (400) @(posedge clk);
    tck_stopped = 1'b0;
    in_shift = 1'b0;
    tck_idle(6);
  endtask

  // tdo and its enable are 0 whenever TRST is asserted or the bench holds tck stopped outside
  // a shift; counted once per core cycle and reported once.
  always @(posedge clk) begin
    if ((tck_stopped || (trst_n === 1'b0)) && ((tdo_oe !== 1'b0) || (tdo !== 1'b0))) begin
      if (tdo_bad_cycles == 0) begin
        $display("ERROR dtm: tdo_oe %b, tdo %b at %0t with TRST %s and tck stopped", tdo_oe, tdo,
                 $time, trst_n ? "released" : "asserted");
      end
      tdo_bad_cycles++;
    end
  end

  initial begin
    logic [31:0] v;
    logic [63:0] cap;
    int unsigned writes_before;
    $timeformat(-9, 3, " ns", 0);
    errors = 0;
    tdo_bad_cycles = 0;
    reads_seen = 0;
    writes_seen = 0;
    in_shift = 1'b0;
    in_update = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    tck_stopped = 1'b0;
    for (int i = 0; i < 128; i++) dm_regs[i] = 32'h0;
    // Power-up from random initial state, tck stopped high: TRST and the core's reset asserted
    // 1 ps in (before them nothing is defined, so the checkers start then), the core's reset
    // released after 40 core cycles, TRST after 400 more, and 400 more with tck still
    // stopped. tdo and its enable stay 0 from TRST on.
    $assertoff;
    #0.001;
    trst_n = 1'b0;
    rst = 1'b1;
    tck_stopped = 1'b1;
    $asserton;
    repeat (40) @(posedge clk);
    rst = 1'b0;
    repeat (400) @(posedge clk);
    trst_n = 1'b1;
    repeat (400) @(posedge clk);
    tck_stopped = 1'b0;
    tck = 1'b0;
    tck_idle(6);
    // After reset the IR holds IDCODE: a 32-bit DR scan reads it without an IR scan.
    scan(1'b0, 32, 64'h0, cap);
    check(cap[31:0] == Idcode, $sformatf("IDCODE 0x%h after Test-Logic-Reset", cap[31:0]));
    check_idcode("by instruction");
    check_dtmcs("after power-on");
    // A DMI session.
    select_ir(IrDmi);
    dmi_write(7'h10, 32'h0000_0001, "before the core reset");
    dmi_write(7'h04, 32'hA5A5_1234, "before the core reset");
    dmi_read(7'h04, v, "before the core reset");
    check(v == 32'hA5A5_1234, $sformatf("data0 0x%h before the core reset", v));
    // Core reset with the dmi instruction selected: the TAP keeps its state and IR, so the
    // next DR scan is a dmi access again.
    core_reset(40);
    dmi_read(7'h04, v, "after the core reset");
    check(v == 32'hA5A5_1234, $sformatf(
          "dmi read 0x%h after the core reset (the IR was reset if this is IDCODE 0x%h)", v, Idcode
          ));
    writes_before = writes_seen;
    dmi_write(7'h05, 32'h0BAD_F00D, "after the core reset");
    check(writes_seen == writes_before + 1, $sformatf(
          "%0d writes reached the debug module for one", writes_seen - writes_before));
    dmi_read(7'h05, v, "after the core reset");
    check(v == 32'h0BAD_F00D, $sformatf("data1 0x%h after the core reset", v));
    // Core reset after a read has been answered: the next scan still captures its data.
    dmi_scan(7'h05, 32'h0, DmiOpRead, cap);
    core_reset(40);
    dmi_scan(7'h0, 32'h0, DmiOpNop, cap);
    check(cap[1:0] == DmiRespSuccess && cap[33:2] == 32'h0BAD_F00D, $sformatf(
          "dmi read of data1 answered before the core reset: op %0d, data 0x%h", cap[1:0], cap[33:2]
          ));
    // Accesses across the core's reset.
    read_across_core_reset(AtUpdate, 32'hA5A5_1234,
                           "read of data0 sent just before the core's reset");
    write_during_core_reset(32'h1234_5678);
    read_across_core_reset(AtRequest, 32'h1234_5678,
                           "read of data0 taken by the debug module at the core's reset");
    read_across_core_reset(AtResponse, 32'h1234_5678,
                           "read of data0 with its response crossing at the core's reset");
    write_just_after_core_reset(32'h5EED_0005);
    check_idcode("after the core resets");
    check_dtmcs("after the core resets");
    // TRST with tck stopped in Shift-DR, then a TRST pulse with the dmi instruction
    // selected: the TAP is reset, the IR is IDCODE again.
    trst_in_shift_dr();
    select_ir(IrDmi);
    trst_n = 1'b0;
    tck_idle(3);
    trst_n = 1'b1;
    tck_idle(6);
    scan(1'b0, 32, 64'h0, cap);
    check(cap[31:0] == Idcode, $sformatf("IDCODE 0x%h after TRST", cap[31:0]));
    check_dtmcs("after TRST");
    select_ir(IrDmi);
    dmi_read_check(7'h05, 32'h5EED_0005, "after TRST");
    if (tdo_bad_cycles != 0) begin
      errors++;
      $display("ERROR dtm: tdo or its enable not 0 for %0d core cycles of TRST or stopped tck",
               tdo_bad_cycles);
    end
    if (errors == 0) begin
      $display("PASS dtm: %0d reads, %0d writes", reads_seen, writes_seen);
      $finish;
    end else begin
      $display("FAIL dtm: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
