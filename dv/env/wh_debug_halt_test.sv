// Halt and resume (RISC-V External Debug Support 0.13.2, "Debug Module": dmcontrol haltreq,
// resumereq and ackhavereset; dmstatus all/any halted, running, resumeack, havereset;
// haltsum0; hartinfo): after the first connection the hart runs (allrunning, anyrunning) and
// ackhavereset leaves anyhavereset and allhavereset clear; each halt shows allhalted
// and anyhalted with running clear, haltsum0 bit 0, dcsr.cause 3 and dpc equal to the model's;
// each resume is acknowledged (allresumeack, anyresumeack) and the hart runs again; a halt
// request while halted changes nothing; dmactive 0 then 1 while halted leaves the hart
// halted (allhalted) and resumable. Program:
// debug_halt.S.
class wh_debug_halt_test extends wh_debug_seq;

  localparam int unsigned Rounds = 4;
  localparam bit [63:0] Magic = 64'h1234_5678_9ABC_DEF0;
  localparam int unsigned RegS2 = 18;

  function new();
    name = "halt";
    declare_cover("DebugHaltResume");
  endfunction

  virtual task body();
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] halted_bits = (32'h1 << wh_debug_agent::StAllhalted) |
        (32'h1 << wh_debug_agent::StAnyhalted);
    dbg.read_status(st);
    $display("DEBUG-TEST halt: dmstatus 0x%h at connection", st);
    check(st[wh_debug_agent::StAllrunning] && st[wh_debug_agent::StAnyrunning], $sformatf(
          "dmstatus 0x%h: not running", st));
    check(!st[wh_debug_agent::StAnyhalted], $sformatf("dmstatus 0x%h: halted at start", st));
    check(!st[wh_debug_agent::StAnyunavail] && !st[wh_debug_agent::StAllunavail], $sformatf(
          "dmstatus 0x%h: unavailable", st));
    dbg.ack_havereset();
    dbg.read_status(st);
    check(!st[wh_debug_agent::StAnyhavereset] && !st[wh_debug_agent::StAllhavereset], $sformatf(
          "dmstatus 0x%h: havereset after ackhavereset", st));
    dbg.dmi_read(wh_debug_agent::DmHartinfo, v);
    $display("DEBUG-TEST halt: hartinfo 0x%h", v);
    for (int unsigned i = 0; i < Rounds; i++) begin
      dbg.wait_cycles(500 + 700 * i);
      dbg.halt(st);
      dbg.dmi_read(wh_debug_agent::DmHaltsum0, v);
      check(v[0], $sformatf("haltsum0 0x%h: hart 0 not halted", v));
      check_entry(3, model.csr.dpc, "halt request");
      count_cover("DebugHaltResume");
      dbg.resume(st);
      check(st[wh_debug_agent::StAllrunning] && !st[wh_debug_agent::StAnyhalted], $sformatf(
            "dmstatus 0x%h after resume", st));
      dbg.dmi_read(wh_debug_agent::DmHaltsum0, v);
      check(!v[0], $sformatf("haltsum0 0x%h: hart 0 halted while running", v));
    end
    // A halt request while halted starts no entry (the scoreboard accepts none: no request
    // is counted) and leaves dcsr and dpc alone.
    sync(1);
    dbg.dmi_write(wh_debug_agent::DmDmcontrol, dbg.ctl(wh_debug_agent::CtlHaltreq));
    dbg.wait_cycles(200);
    dbg.dmi_write(wh_debug_agent::DmDmcontrol, dbg.ctl());
    dbg.read_status(st);
    check(st[wh_debug_agent::StAllhalted], $sformatf("dmstatus 0x%h after haltreq while halted", st
          ));
    check_entry(3, model.csr.dpc, "halt request while halted");
    // dmactive 0 then 1 while halted (a debugger that connects again, as OpenOCD does when it
    // examines a target): the debug module is reset but the hart stays halted, so the new
    // session sees allhalted and can run commands and resume.
    dbg.activate();
    dbg.wait_status(halted_bits, halted_bits, "allhalted after dmactive 0 then 1", st);
    check(!st[wh_debug_agent::StAnyrunning], $sformatf(
          "dmstatus 0x%h: running after dmactive 0 then 1 while halted", st));
    dbg.write_gpr(RegS2, Magic);
    release_phase(1);
  endtask

endclass
