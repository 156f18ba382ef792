// Debug agent: a debugger on the core's JTAG pins (RISC-V External Debug Support 0.13.2,
// chapters "Debug Transport Module", "Debug Module Interface" and "Debug Module"), class
// based, through wh_jtag_driver.
// Transport: TAP reset, IDCODE, dtmcs (abits, idle, dmireset, dmihardreset) and DMI scans;
// a DMI access is one scan that starts it and, after `idle` Run-Test/Idle cycles, one nop scan
// that collects its status and read data; a busy status (3) is cleared by dmireset and the
// collecting scan repeated with one more idle cycle; a failed status (2) is an error.
// Debug module: activation, halt and resume (dmstatus all/any fields, resumeack), halt on
// reset and ndmreset, ackhavereset, Access Register commands (64-bit GPRs and CSRs, with
// transfer and postexec), abstractauto, program buffer execution, System Bus Access (8 to
// 64 bits, autoincrement, readonaddr, readondata, sberror) and triggers through abstract CSR
// writes. Every poll has a bound (`poll_limit` reads); a missed bound, a failed DMI access or
// an unexpected status is an agent error that fails the run.
// For the scoreboard: halt requests issued and taken (a halt entry on the trace is accepted
// only while one is outstanding, or with an external debugger), halt on reset armed, and the halted_o checks of the
// integration guide (halted_o high within `edge_bound` cycles of a debug-mode entry, low
// within `edge_bound` cycles of a DRET).
class wh_debug_agent;

  // JTAG instructions (5-bit IR) of the specification's DTM.
  localparam int unsigned IrLen = 5;
  localparam bit [4:0] IrIdcode = 5'h01;
  localparam bit [4:0] IrDtmcs = 5'h10;
  localparam bit [4:0] IrDmi = 5'h11;
  // dtmcs fields.
  localparam int unsigned DtmcsDmireset = 16;
  localparam int unsigned DtmcsDmihardreset = 17;
  // DMI operations and status.
  localparam bit [1:0] DmiRead = 2'd1;
  localparam bit [1:0] DmiWrite = 2'd2;
  localparam bit [1:0] DmiBusy = 2'd3;
  localparam bit [1:0] DmiFailed = 2'd2;
  // Debug module registers.
  localparam bit [6:0] DmData0 = 7'h04;
  localparam bit [6:0] DmData1 = 7'h05;
  localparam bit [6:0] DmDmcontrol = 7'h10;
  localparam bit [6:0] DmDmstatus = 7'h11;
  localparam bit [6:0] DmHartinfo = 7'h12;
  localparam bit [6:0] DmAbstractcs = 7'h16;
  localparam bit [6:0] DmCommand = 7'h17;
  localparam bit [6:0] DmAbstractauto = 7'h18;
  localparam bit [6:0] DmProgbuf0 = 7'h20;
  localparam bit [6:0] DmSbcs = 7'h38;
  localparam bit [6:0] DmSbaddress0 = 7'h39;
  localparam bit [6:0] DmSbaddress1 = 7'h3A;
  localparam bit [6:0] DmSbdata0 = 7'h3C;
  localparam bit [6:0] DmSbdata1 = 7'h3D;
  localparam bit [6:0] DmHaltsum0 = 7'h40;
  // dmcontrol fields.
  localparam int unsigned CtlHaltreq = 31;
  localparam int unsigned CtlResumereq = 30;
  localparam int unsigned CtlAckhavereset = 28;
  localparam int unsigned CtlSetresethaltreq = 3;
  localparam int unsigned CtlClrresethaltreq = 2;
  localparam int unsigned CtlNdmreset = 1;
  localparam int unsigned CtlDmactive = 0;
  // dmstatus fields.
  localparam int unsigned StAllhavereset = 19;
  localparam int unsigned StAnyhavereset = 18;
  localparam int unsigned StAllresumeack = 17;
  localparam int unsigned StAnyresumeack = 16;
  localparam int unsigned StAllnonexistent = 15;
  localparam int unsigned StAnynonexistent = 14;
  localparam int unsigned StAllunavail = 13;
  localparam int unsigned StAnyunavail = 12;
  localparam int unsigned StAllrunning = 11;
  localparam int unsigned StAnyrunning = 10;
  localparam int unsigned StAllhalted = 9;
  localparam int unsigned StAnyhalted = 8;
  localparam int unsigned StAuthenticated = 7;
  localparam int unsigned StHasresethaltreq = 5;
  localparam bit [3:0] DmVersion013 = 4'd2;
  // abstractcs fields.
  localparam int unsigned AcsBusy = 12;
  localparam int unsigned AcsCmderrLo = 8;
  localparam bit [2:0] CmderrNone = 3'd0;
  localparam bit [2:0] CmderrNotSupported = 3'd2;
  localparam bit [2:0] CmderrException = 3'd3;
  // Access Register command fields.
  localparam int unsigned CmdAarsizeLo = 20;
  localparam int unsigned CmdPostexec = 18;
  localparam int unsigned CmdTransfer = 17;
  localparam int unsigned CmdWrite = 16;
  localparam bit [2:0] Aarsize32 = 3'd2;
  localparam bit [2:0] Aarsize64 = 3'd3;
  localparam bit [2:0] Aarsize128 = 3'd4;
  localparam bit [15:0] RegnoGprBase = 16'h1000;
  // sbcs fields.
  localparam int unsigned SbVersionLo = 29;
  localparam int unsigned SbBusyerror = 22;
  localparam int unsigned SbBusy = 21;
  localparam int unsigned SbReadonaddr = 20;
  localparam int unsigned SbAccessLo = 17;
  localparam int unsigned SbAutoincrement = 16;
  localparam int unsigned SbReadondata = 15;
  localparam int unsigned SbErrorLo = 12;
  localparam int unsigned SbAsizeLo = 5;
  // CSRs the agent reaches by Access Register.
  localparam bit [11:0] CsrTselect = 12'h7A0;
  localparam bit [11:0] CsrTdata1 = 12'h7A1;
  localparam bit [11:0] CsrTdata2 = 12'h7A2;
  localparam bit [11:0] CsrTinfo = 12'h7A4;
  localparam bit [11:0] CsrDcsr = 12'h7B0;
  localparam bit [11:0] CsrDpc = 12'h7B1;

  wh_jtag_driver jtag;
  virtual wh_tb_jtag_if vif;
  int unsigned abits;
  int unsigned idle;
  int unsigned poll_limit = 300;
  int unsigned max_idle = 64;
  bit [4:0] current_ir = 5'h1F;
  longint unsigned dmi_accesses;
  longint unsigned dmi_busy_retries;
  int errors;
  string reason;
  // For the scoreboard: halt requests issued and taken, halt on reset armed; with a debugger
  // outside the bench (remote_bitbang) its requests are not known and every halt is accepted.
  bit external_debugger;
  int requests_issued;
  int halts_taken;
  bit reset_halt_armed;
  int reset_halts_taken;
  // halted_o checks.
  int edge_bound = 8;
  longint unsigned cycle;
  protected int rise_due;
  protected int fall_due;

  function new(virtual wh_tb_jtag_if vif);
    this.vif = vif;
    jtag = new(vif);
    rise_due = -1;
    fall_due = -1;
  endfunction

  function void error(string msg);
    errors++;
    if (reason == "") reason = msg;
    $display("DEBUG-AGENT-ERROR %0t %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Scoreboard hooks and the halted_o monitor
  // ---------------------------------------------------------------------------------------
  function void halt_taken();
    halts_taken++;
  endfunction

  function void reset_halt_taken();
    reset_halts_taken++;
  endfunction

  function void entry_seen();
    rise_due = edge_bound;
  endfunction

  function void dret_seen();
    fall_due = edge_bound;
  endfunction

  // halted_o against the entries and DRETs the scoreboard reports.
  // One core cycle, called by the bench at each rising clock edge.
  function void monitor_tick();
    cycle++;
    if (vif.ndmreset === 1'b1 || vif.rst !== 1'b0) begin
      rise_due = -1;
      fall_due = -1;
    end
    if (rise_due >= 0) begin
      if (vif.halted === 1'b1) rise_due = -1;
      else if (rise_due-- == 0) error("halted_o did not rise after a debug-mode entry");
    end
    if (fall_due >= 0) begin
      if (vif.halted === 1'b0) fall_due = -1;
      else if (fall_due-- == 0) error("halted_o did not fall after DRET");
    end
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Transport
  // ---------------------------------------------------------------------------------------
  task automatic select_ir(bit [4:0] ir);
    logic [127:0] unused;
    if (current_ir == ir) return;
    jtag.scan_ir(IrLen, 128'(ir), unused);
    current_ir = ir;
  endtask

  task automatic read_idcode(output bit [31:0] id);
    logic [127:0] out;
    select_ir(IrIdcode);
    jtag.scan_dr(32, '0, out);
    id = out[31:0];
  endtask

  task automatic read_dtmcs(output bit [31:0] v);
    logic [127:0] out;
    select_ir(IrDtmcs);
    jtag.scan_dr(32, '0, out);
    v = out[31:0];
  endtask

  task automatic write_dtmcs(bit [31:0] v);
    logic [127:0] out;
    select_ir(IrDtmcs);
    jtag.scan_dr(32, 128'(v), out);
  endtask

  // TAP reset, IDCODE (bit 0 set), dtmcs: version 1 (0.13), abits and idle.
  task automatic connect(output bit [31:0] idcode);
    bit [31:0] dtmcs;
    jtag.idle_pins();
    jtag.reset_tap();
    current_ir = IrIdcode;  // the TAP selects IDCODE in Test-Logic-Reset
    read_idcode(idcode);
    if (idcode[0] !== 1'b1) error($sformatf("IDCODE 0x%h: bit 0 is not 1", idcode));
    read_dtmcs(dtmcs);
    if (dtmcs[3:0] != 4'd1) error($sformatf("dtmcs 0x%h: version is not 1 (0.13)", dtmcs));
    abits = dtmcs[9:4];
    idle  = dtmcs[14:12];
    if (abits < 7) error($sformatf("dtmcs 0x%h: abits %0d below 7", dtmcs, abits));
    if (dtmcs[11:10] != 2'd0) error($sformatf("dtmcs 0x%h: dmistat not 0 after reset", dtmcs));
  endtask

  task automatic dmireset();
    write_dtmcs(32'h1 << DtmcsDmireset);
  endtask

  task automatic dmihardreset();
    write_dtmcs(32'h1 << DtmcsDmihardreset);
  endtask

  // One DMI access; returns its read data (reads) and status (0 or 2). A busy status means
  // the access is still in flight: dmireset clears the sticky busy and lets it complete
  // ("dtmcs", dmireset), so only the collecting nop scan is repeated, with one more idle
  // cycle each time; the access itself is never sent twice.
  task automatic dmi_access(bit [1:0] op, bit [6:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit [1:0] status);
    logic [127:0] din;
    logic [127:0] dout;
    int unsigned len = abits + 34;
    int unsigned tries = 0;
    // After an error the run is ending: no more scans.
    if (errors > 0) begin
      rdata  = '0;
      status = DmiFailed;
      return;
    end
    select_ir(IrDmi);
    din = '0;
    din[1:0] = op;
    din[33:2] = wdata;
    din[34+:7] = addr;
    jtag.scan_dr(len, din, dout);
    dmi_accesses++;
    forever begin
      jtag.run_idle(idle);
      jtag.scan_dr(len, '0, dout);
      status = dout[1:0];
      rdata  = dout[33:2];
      if (status != DmiBusy) break;
      dmi_busy_retries++;
      dmireset();
      select_ir(IrDmi);
      if (idle < max_idle) idle++;
      if (++tries > poll_limit) begin
        error($sformatf("DMI access to 0x%h busy after %0d tries", addr, tries));
        break;
      end
    end
    if (status == DmiFailed && errors == 0) begin
      error($sformatf("DMI access to 0x%h failed (op 2)", addr));
    end
  endtask

  task automatic dmi_read(bit [6:0] addr, output bit [31:0] data);
    bit [1:0] status;
    dmi_access(DmiRead, addr, '0, data, status);
  endtask

  task automatic dmi_write(bit [6:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit [ 1:0] status;
    dmi_access(DmiWrite, addr, data, unused, status);
  endtask

  // ---------------------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------------------
  function bit [31:0] ctl(int unsigned bitpos = 32);
    bit [31:0] v = 32'h1 << CtlDmactive;
    if (bitpos < 32) v[bitpos] = 1'b1;
    return v;
  endfunction

  task automatic read_status(output bit [31:0] st);
    dmi_read(DmDmstatus, st);
  endtask

  // dmactive = 1 (after a dmactive = 0 pulse): dmcontrol reads it back, dmstatus version 2.
  task automatic activate();
    bit [31:0] v;
    dmi_write(DmDmcontrol, 32'h0);
    dmi_write(DmDmcontrol, ctl());
    for (int unsigned i = 0; i < poll_limit; i++) begin
      dmi_read(DmDmcontrol, v);
      if (v[CtlDmactive]) break;
    end
    if (!v[CtlDmactive]) error("dmcontrol.dmactive does not read 1");
    read_status(v);
    if (v[3:0] != DmVersion013) error($sformatf("dmstatus 0x%h: version is not 2", v));
    if (!v[StAuthenticated]) error($sformatf("dmstatus 0x%h: not authenticated", v));
    if (v[StAnynonexistent] || v[StAllnonexistent])
      error($sformatf("dmstatus 0x%h: hart 0 nonexistent", v));
  endtask

  // Polls dmstatus until (status & mask) == value; returns the last status.
  task automatic wait_status(bit [31:0] mask, bit [31:0] value, string what, output bit [31:0] st);
    for (int unsigned i = 0; i < poll_limit; i++) begin
      read_status(st);
      if ((st & mask) == value) return;
    end
    error($sformatf("dmstatus 0x%h: %s not reached", st, what));
  endtask

  // haltreq until allhalted, then haltreq cleared; checks the all/any fields halted.
  // (A hart already halted gets no request. A request that an entry of another cause
  // overtook is dropped once haltreq is clear, so the scoreboard accepts no later halt.)
  task automatic halt(output bit [31:0] st);
    bit [31:0] halted_bits = (32'h1 << StAllhalted) | (32'h1 << StAnyhalted);
    read_status(st);
    if (st[StAllhalted]) return;
    requests_issued++;
    dmi_write(DmDmcontrol, ctl(CtlHaltreq));
    wait_status(halted_bits, halted_bits, "allhalted after haltreq", st);
    dmi_write(DmDmcontrol, ctl());
    if (st[StAnyrunning] || st[StAllrunning])
      error($sformatf("dmstatus 0x%h: running while halted", st));
    wait_cycles(4 * edge_bound);
    if (halts_taken < requests_issued) requests_issued = halts_taken;
  endtask

  // resumereq until allresumeack (the hart may have halted again since: a step, a trigger, an
  // EBREAK; callers that expect it running check dmstatus themselves).
  task automatic resume(output bit [31:0] st);
    bit [31:0] ack_bits = (32'h1 << StAllresumeack) | (32'h1 << StAnyresumeack);
    dmi_write(DmDmcontrol, ctl(CtlResumereq));
    wait_status(ack_bits, ack_bits, "allresumeack after resumereq", st);
    dmi_write(DmDmcontrol, ctl());
  endtask

  // A single step was resumed: waits for the hart to halt again.
  task automatic wait_halted(output bit [31:0] st);
    bit [31:0] halted_bits = (32'h1 << StAllhalted) | (32'h1 << StAnyhalted);
    wait_status(halted_bits, halted_bits, "allhalted", st);
  endtask

  task automatic ack_havereset();
    dmi_write(DmDmcontrol, ctl(CtlAckhavereset));
    dmi_write(DmDmcontrol, ctl());
  endtask

  // setresethaltreq, an ndmreset pulse, then the hart halts before its first instruction.
  task automatic reset_halt(output bit [31:0] st);
    bit [31:0] v = ctl(CtlSetresethaltreq);
    dmi_write(DmDmcontrol, v);
    reset_halt_armed = 1'b1;
    ndmreset_pulse();
    wait_halted(st);
  endtask

  task automatic ndmreset_pulse();
    dmi_write(DmDmcontrol, ctl(CtlNdmreset));
    dmi_write(DmDmcontrol, ctl());
  endtask

  task automatic clear_reset_halt();
    dmi_write(DmDmcontrol, ctl(CtlClrresethaltreq));
    reset_halt_armed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Abstract commands
  // ---------------------------------------------------------------------------------------
  // Waits for abstractcs.busy = 0; returns cmderr.
  task automatic wait_abstract(output bit [2:0] cmderr);
    bit [31:0] acs;
    for (int unsigned i = 0; i < poll_limit; i++) begin
      dmi_read(DmAbstractcs, acs);
      if (!acs[AcsBusy]) break;
    end
    if (acs[AcsBusy]) error("abstractcs.busy does not clear");
    cmderr = acs[AcsCmderrLo+:3];
  endtask

  task automatic clear_cmderr();
    dmi_write(DmAbstractcs, 32'h7 << AcsCmderrLo);
  endtask

  static function bit [31:0] access_register(bit [15:0] regno, bit write, bit transfer,
                                             bit postexec, bit [2:0] aarsize = Aarsize64);
    bit [31:0] c = '0;
    c[15:0] = regno;
    c[CmdWrite] = write;
    c[CmdTransfer] = transfer;
    c[CmdPostexec] = postexec;
    c[CmdAarsizeLo+:3] = aarsize;
    return c;
  endfunction

  // Runs command `cmd`; returns cmderr (and clears it when set).
  task automatic execute(bit [31:0] cmd, output bit [2:0] cmderr);
    dmi_write(DmCommand, cmd);
    wait_abstract(cmderr);
    if (cmderr != CmderrNone) clear_cmderr();
  endtask

  task automatic write_data64(bit [63:0] value);
    dmi_write(DmData0, value[31:0]);
    dmi_write(DmData1, value[63:32]);
  endtask

  task automatic read_data64(output bit [63:0] value);
    bit [31:0] lo;
    bit [31:0] hi;
    dmi_read(DmData0, lo);
    dmi_read(DmData1, hi);
    value = {hi, lo};
  endtask

  // 64-bit register read (regno: CSR 0x0000..0x0FFF, GPR 0x1000..0x101F).
  task automatic reg_read(bit [15:0] regno, output bit [63:0] value, output bit [2:0] cmderr,
                          input bit postexec = 1'b0);
    execute(access_register(regno, 1'b0, 1'b1, postexec), cmderr);
    read_data64(value);
  endtask

  task automatic reg_write(bit [15:0] regno, bit [63:0] value, output bit [2:0] cmderr,
                           input bit postexec = 1'b0);
    write_data64(value);
    execute(access_register(regno, 1'b1, 1'b1, postexec), cmderr);
  endtask

  // The same, an error unless cmderr is 0.
  task automatic read_reg(bit [15:0] regno, output bit [63:0] value);
    bit [2:0] cmderr;
    reg_read(regno, value, cmderr);
    if (cmderr != CmderrNone) error($sformatf("register 0x%h read: cmderr %0d", regno, cmderr));
  endtask

  task automatic write_reg(bit [15:0] regno, bit [63:0] value);
    bit [2:0] cmderr;
    reg_write(regno, value, cmderr);
    if (cmderr != CmderrNone) error($sformatf("register 0x%h write: cmderr %0d", regno, cmderr));
  endtask

  task automatic read_gpr(int unsigned n, output bit [63:0] value);
    read_reg(RegnoGprBase + 16'(n), value);
  endtask

  task automatic write_gpr(int unsigned n, bit [63:0] value);
    write_reg(RegnoGprBase + 16'(n), value);
  endtask

  task automatic read_csr(bit [11:0] addr, output bit [63:0] value);
    read_reg({4'h0, addr}, value);
  endtask

  task automatic write_csr(bit [11:0] addr, bit [63:0] value);
    write_reg({4'h0, addr}, value);
  endtask

  // Program buffer: words from progbuf0 on.
  task automatic write_progbuf(bit [31:0] words[$]);
    foreach (words[i]) dmi_write(DmProgbuf0 + 7'(i), words[i]);
  endtask

  // Executes the program buffer without a transfer; returns cmderr (cleared when set).
  task automatic exec_progbuf(output bit [2:0] cmderr);
    execute(access_register(16'h1000, 1'b0, 1'b0, 1'b1), cmderr);
  endtask

  task automatic set_abstractauto(bit [11:0] data_mask, bit [15:0] progbuf_mask);
    dmi_write(DmAbstractauto, {progbuf_mask, 4'h0, data_mask});
  endtask

  // Trigger `index`: tdata1 and tdata2 by abstract CSR writes (tdata2 first, as the
  // specification recommends so no trigger fires on a half-written pair).
  task automatic set_trigger(int unsigned index, bit [63:0] tdata1, bit [63:0] tdata2);
    write_csr(CsrTselect, 64'(index));
    write_csr(CsrTdata1, 64'h0);
    write_csr(CsrTdata2, tdata2);
    write_csr(CsrTdata1, tdata1);
  endtask

  task automatic clear_trigger(int unsigned index);
    write_csr(CsrTselect, 64'(index));
    write_csr(CsrTdata1, 64'h0);
  endtask

  // ---------------------------------------------------------------------------------------
  // System Bus Access
  // ---------------------------------------------------------------------------------------
  static function bit [31:0] sbcs_value(bit [2:0] access, bit autoinc, bit readonaddr,
                                        bit readondata);
    bit [31:0] v = '0;
    v[SbAccessLo+:3] = access;
    v[SbAutoincrement] = autoinc;
    v[SbReadonaddr] = readonaddr;
    v[SbReadondata] = readondata;
    return v;
  endfunction

  task automatic read_sbcs(output bit [31:0] v);
    dmi_read(DmSbcs, v);
  endtask

  // Waits for sbbusy = 0; returns sbcs.
  task automatic wait_sb(output bit [31:0] v);
    for (int unsigned i = 0; i < poll_limit; i++) begin
      read_sbcs(v);
      if (!v[SbBusy]) return;
    end
    error("sbcs.sbbusy does not clear");
  endtask

  task automatic set_sbcs(bit [2:0] access, bit autoinc = 1'b0, bit readonaddr = 1'b0,
                          bit readondata = 1'b0);
    // sberror and sbbusyerror are write-1-to-clear: cleared with every configuration.
    dmi_write(DmSbcs, sbcs_value(access, autoinc, readonaddr, readondata
              ) | (32'h7 << SbErrorLo) | (32'h1 << SbBusyerror));
  endtask

  task automatic set_sbaddress(bit [63:0] addr);
    dmi_write(DmSbaddress1, addr[63:32]);
    dmi_write(DmSbaddress0, addr[31:0]);
  endtask

  // One write of 2^access bytes (access 0..3) at addr; returns sberror.
  task automatic sb_write(bit [63:0] addr, bit [2:0] access, bit [63:0] data,
                          output bit [2:0] sberror);
    bit [31:0] v;
    set_sbcs(access);
    set_sbaddress(addr);
    if (access == 3'd3) dmi_write(DmSbdata1, data[63:32]);
    dmi_write(DmSbdata0, data[31:0]);
    wait_sb(v);
    sberror = v[SbErrorLo+:3];
  endtask

  // One read with sbreadonaddr; returns the data and sberror.
  task automatic sb_read(bit [63:0] addr, bit [2:0] access, output bit [63:0] data,
                         output bit [2:0] sberror);
    bit [31:0] v;
    bit [31:0] lo;
    bit [31:0] hi = '0;
    set_sbcs(access, 1'b0, 1'b1, 1'b0);
    set_sbaddress(addr);
    wait_sb(v);
    sberror = v[SbErrorLo+:3];
    if (access == 3'd3) dmi_read(DmSbdata1, hi);
    dmi_read(DmSbdata0, lo);
    data = {hi, lo};
  endtask

endclass
