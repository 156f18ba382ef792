// Base class of the debug tests: a sequence of debugger operations (wh_debug_agent) run
// beside a test program (dv/tests/cases/debug_<name>.S), with the reference model, the
// scoreboard and both memories at hand for its expected values. A subclass implements
// body(); run() connects (TAP reset, IDCODE, dtmcs), activates the debug module, runs body()
// and sets `done`. check() records a failure; the run fails when any check failed or body()
// did not finish before the program ended.
// Synchronisation with the program: the program sets s10 = n when it reaches its phase n
// and then loops until s11 == n (DBG_PHASE in debug_macros.h); sync(n) halts the hart until
// it is in phase n (resuming and halting again while it is not), release_phase(n) writes s11 = n
// and resumes. Cover points of the bench side are counted in wh_dv_pkg::core_cover (name
// Debug...), so a program requires them like the core's (REQUIRE_COVER).
class wh_debug_seq;

  localparam int unsigned RegS10 = 26;
  localparam int unsigned RegS11 = 27;
  localparam int unsigned SyncTries = 16;
  localparam int unsigned SyncGapCycles = 400;
  // The debug ROM's scratch register (the debug module's documentation, "Debug ROM"): while
  // the hart is halted the register holds the ROM's values and its own value sits in
  // dscratch0, where abstract commands read and write it; the ROM restores it before the
  // program buffer and at resume. So the model's register is not the debugger's view
  // while halted: tests check it against the program's value (and the program after resume).
  localparam int unsigned RomScratchReg = 8;

  // tdata1 fields of the trigger tests (the debug specification's "Trigger Module": type,
  // dmode; mcontrol6 select, size, action, chain, match, m, u, execute, store, load; icount
  // count, m, action) and the dcsr bits their runs set.
  localparam bit [63:0] TrigMc6 = 64'h6 << 60;
  localparam bit [63:0] TrigIcount = 64'h3 << 60;
  localparam bit [63:0] TrigDmode = 64'h1 << 59;
  localparam bit [63:0] TrigSelect = 64'h1 << 21;
  localparam bit [63:0] TrigSize8 = 64'h1 << 16;
  localparam bit [63:0] TrigSize16 = 64'h2 << 16;
  localparam bit [63:0] TrigSize32 = 64'h3 << 16;
  localparam bit [63:0] TrigAction1 = 64'h1 << 12;
  localparam bit [63:0] TrigChain = 64'h1 << 11;
  localparam bit [63:0] TrigNapot = 64'h1 << 7;
  localparam bit [63:0] TrigGe = 64'h2 << 7;
  localparam bit [63:0] TrigLt = 64'h3 << 7;
  localparam bit [63:0] TrigMaskLo = 64'h4 << 7;
  localparam bit [63:0] TrigMaskHi = 64'h5 << 7;
  localparam bit [63:0] TrigM = 64'h1 << 6;
  localparam bit [63:0] TrigU = 64'h1 << 3;
  localparam bit [63:0] TrigExec = 64'h4;
  localparam bit [63:0] TrigStore = 64'h2;
  localparam bit [63:0] TrigLoad = 64'h1;
  localparam bit [63:0] DcsrEbreakm = 64'h8000;
  localparam bit [63:0] DcsrPrvMask = 64'h3;

  wh_debug_agent dbg;
  wh_rv_model model;
  wh_program prog;
  wh_sparse_mem axi_mem;
  wh_sparse_mem model_mem;
  string name = "debug";
  bit done;
  int errors;
  string reason;
  bit [31:0] idcode;
  bit [31:0] status;

  function void setup(wh_debug_agent dbg, wh_rv_model model, wh_program prog, wh_sparse_mem axi_mem,
                      wh_sparse_mem model_mem);
    this.dbg = dbg;
    this.model = model;
    this.prog = prog;
    this.axi_mem = axi_mem;
    this.model_mem = model_mem;
  endfunction

  function void check(bit ok, string msg);
    if (ok) return;
    errors++;
    if (reason == "") reason = {name, ": ", msg};
    $display("DEBUG-TEST-FAIL %0t %s: %s", $time, name, msg);
  endfunction

  static function void count_cover(string point);
    if (wh_dv_pkg::core_cover.exists(point)) wh_dv_pkg::core_cover[point]++;
    else wh_dv_pkg::core_cover[point] = 1;
  endfunction

  // The bench's cover points start at 0, so a program that requires one fails when missed.
  static function void declare_cover(string point);
    if (!wh_dv_pkg::core_cover.exists(point)) wh_dv_pkg::core_cover[point] = 0;
  endfunction

  function bit [63:0] sym(string s);
    bit [63:0] a = prog.elf.symbol(s);
    check(a != 0, {"no symbol ", s});
    return a;
  endfunction

  virtual task body();
  endtask

  task run();
    dbg.connect(idcode);
    dbg.activate();
    body();
    done = 1'b1;
    $display("DEBUG-TEST %s done: %0d errors, %0d DMI accesses (%0d busy), %0d tck", name, errors,
             dbg.dmi_accesses, dbg.dmi_busy_retries, dbg.jtag.clocks);
  endtask

  // Halts until the program is in phase n (s10 == n); the hart stays halted.
  task automatic sync(int unsigned n);
    bit [63:0] phase;
    for (int unsigned i = 0; i < SyncTries; i++) begin
      dbg.halt(status);
      dbg.read_gpr(RegS10, phase);
      if (phase == 64'(n)) return;
      dbg.resume(status);
      dbg.wait_cycles(SyncGapCycles);
    end
    check(1'b0, $sformatf("program did not reach phase %0d", n));
  endtask

  task automatic release_phase(int unsigned n);
    dbg.write_gpr(RegS11, 64'(n));
    dbg.resume(status);
  endtask

  // Register reads compared with the model (the model has followed every retirement of the
  // debug ROM up to the read).
  task automatic check_gpr(int unsigned n, string what = "");
    bit [63:0] v;
    dbg.read_gpr(n, v);
    if (model.x_undef[n] || n == RomScratchReg) return;
    check(v == model.x[n], $sformatf("x%0d read 0x%h, model 0x%h %s", n, v, model.x[n], what));
  endtask

  task automatic check_csr(bit [11:0] addr, string what = "");
    bit [63:0] v;
    bit [63:0] m;
    dbg.read_csr(addr, v);
    m = model.csr.read(addr);
    check(v == m, $sformatf("CSR 0x%h read 0x%h, model 0x%h %s", addr, v, m, what));
  endtask

  // dcsr.cause and dpc after an entry: dpc == `dpc` and the model's dpc.
  task automatic check_entry(int unsigned cause, bit [63:0] dpc, string what);
    bit [63:0] dcsr;
    bit [63:0] v;
    dbg.read_csr(wh_debug_agent::CsrDcsr, dcsr);
    check(dcsr[8:6] == 3'(cause), $sformatf(
          "%s: dcsr.cause %0d, expected %0d", what, dcsr[8:6], cause));
    check(dcsr == model.csr.dcsr, $sformatf("%s: dcsr 0x%h, model 0x%h", what, dcsr, model.csr.dcsr
          ));
    dbg.read_csr(wh_debug_agent::CsrDpc, v);
    check(v == dpc, $sformatf("%s: dpc 0x%h, expected 0x%h", what, v, dpc));
    check(v == model.csr.dpc, $sformatf("%s: dpc 0x%h, model 0x%h", what, v, model.csr.dpc));
  endtask

  // Resumes at `pc` in privilege `prv` with dcsr.ebreakm (dcsr otherwise `dcsr`), waits for
  // the next halt, checks dcsr.cause and dpc against `cause`, `dpc` and the model; `hit` tells
  // whether dpc is the expected one.
  task automatic run_to_halt(bit [63:0] dcsr, bit [63:0] pc, int unsigned cause, bit [63:0] dpc,
                             string what, output bit hit, input bit [1:0] prv = 2'b11);
    bit [31:0] st;
    bit [63:0] v;
    dbg.write_csr(wh_debug_agent::CsrDpc, pc);
    dbg.write_csr(wh_debug_agent::CsrDcsr, (dcsr & ~DcsrPrvMask) | DcsrEbreakm | 64'(prv));
    dbg.resume(st);
    dbg.wait_halted(st);
    check_entry(cause, dpc, what);
    dbg.read_csr(wh_debug_agent::CsrDpc, v);
    hit = (v == dpc);
  endtask

  // Program buffer words followed by EBREAK (whether or not the module has an implicit one).
  static function void pb(ref bit [31:0] words[$], input bit [31:0] w);
    words.push_back(w);
  endfunction

endclass
