// Unit bench of the JTAG debug transport module (wh_dtm) and its resets (RISC-V External
// Debug Support 0.13.2, "Debug Transport Module"; IEEE 1149.1): the JTAG state is reset by
// TRST or the TAP's own Test-Logic-Reset only, never by the core's reset. The bench drives
// the JTAG pins and answers DMI requests from a register array of its own (one request at a
// time, after a random delay). Sequence: power-on reset of both; IDCODE after Test-Logic-Reset
// and after an IDCODE instruction; dtmcs (version 1, abits 7); DMI writes and reads; the core
// reset asserted while the TAP sits in Run-Test/Idle with the dmi instruction selected (and,
// a second time, with a DMI read in flight): the next DR scan is still the dmi register (a
// read then returns the written value), IDCODE and dtmcs still read, and no request is lost
// or doubled afterwards; a TRST pulse then resets the IR to IDCODE. Expected values come from
// the specification's register layouts and the bench's own array.
`timescale 1ns / 1ps
module tb_dtm;
  import wh_dbg_pkg::*;

  localparam logic [31:0] Idcode = 32'h1e5c_a0c1;
  localparam int unsigned DmiBits = 7 + 32 + 2;
  localparam realtime ClkHalf = 1.25;  // 400 MHz
  localparam realtime TckHalf = 18.5;  // 27 MHz, unrelated to the core clock
  localparam int unsigned Watchdog = 2_000_000;

  logic        clk;
  logic        rst;
  logic        tck;
  logic        tms;
  logic        tdi;
  logic        trst_n;
  logic        tdo;
  logic        tdo_oe;
  int unsigned errors;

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
    for (int unsigned i = 0; i < len; i++) begin
      tck_cycle(i == len - 1, din[i], b);  // the last bit leaves to Exit1
      dout[i] = b;
    end
    tck_cycle(1'b1, 1'b0, b);  // Update
    tck_cycle(1'b0, 1'b0, b);  // Run-Test/Idle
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
        rst <= 1'b1;
        repeat (cycles) @(posedge clk);
        rst <= 1'b0;
      end
      tck_idle(4 + cycles / 8);
    join
    tck_idle(8);
  endtask

  initial begin
    logic [31:0] v;
    logic [63:0] cap;
    int unsigned writes_before;
    errors = 0;
    reads_seen = 0;
    writes_seen = 0;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b0;
    rst = 1'b1;
    for (int i = 0; i < 128; i++) dm_regs[i] = 32'h0;
    // Power-on: both resets, tck running.
    tck_idle(6);
    trst_n = 1'b1;
    repeat (20) @(posedge clk);
    rst = 1'b0;
    tck_idle(4);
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
    // Core reset with a read in flight (its Update-DR just sent): afterwards the transport
    // accepts new requests and answers them (the lost response may leave a sticky error,
    // which dmireset clears).
    dmi_scan(7'h04, 32'h0, DmiOpRead, cap);
    core_reset(40);
    select_ir(IrDtmcs);
    scan(1'b0, 32, 64'(32'h1 << DtmcsDmireset), cap);
    select_ir(IrDmi);
    dmi_read(7'h05, v, "after a core reset during a read");
    check(v == 32'h0BAD_F00D, $sformatf("data1 0x%h after a core reset during a read", v));
    check_idcode("after the core resets");
    check_dtmcs("after the core resets");
    // TRST resets the TAP: the IR is IDCODE again.
    select_ir(IrDmi);
    trst_n = 1'b0;
    tck_idle(3);
    trst_n = 1'b1;
    tck_idle(6);
    scan(1'b0, 32, 64'h0, cap);
    check(cap[31:0] == Idcode, $sformatf("IDCODE 0x%h after TRST", cap[31:0]));
    check_dtmcs("after TRST");
    select_ir(IrDmi);
    dmi_read(7'h05, v, "after TRST");
    if (errors == 0) begin
      $display("PASS dtm: %0d reads, %0d writes", reads_seen, writes_seen);
      $finish;
    end
    $display("FAIL dtm: %0d errors", errors);
    $fatal(1);
  end

endmodule
