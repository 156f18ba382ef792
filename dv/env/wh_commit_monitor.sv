// Commit monitor: samples the commit trace each core cycle and turns a retirement group into
// one record per retired instruction, in slot order, followed by one record for a trap taken
// in that cycle (the trapping instruction did not retire). The group's store is attached to
// the slot named by mem_slot, its data cut to the access size. Records go to `out` for the
// scoreboard; `group_sizes` counts the groups by size for the coverage collector.
class wh_commit_monitor;

  localparam int unsigned Width = wh_cfg_pkg::CommitWidth;

  virtual wh_tb_trace_if vif;
  mailbox #(wh_retire_t) out;
  longint unsigned cycles;
  longint unsigned last_retire_cycle;
  longint unsigned retired;
  int group_sizes[Width+1];
  int errors;
  // With keep_etrace set, every record is also queued in etrace_q for the E-Trace checker.
  bit keep_etrace;
  wh_retire_t etrace_q[$];

  function new(virtual wh_tb_trace_if vif);
    this.vif = vif;
    out = new();
  endfunction

  function void error(string msg);
    errors++;
    $display("TRACE-ERROR %0t %s", $time, msg);
  endfunction

  protected function void sample ();
    int n = 0;
    for (int i = 0; i < Width; i++) begin
      if (vif.slot_valid[i]) begin
        wh_retire_t r = '{default: 0};
        if (i != n) error($sformatf("slot %0d valid after an empty slot", i));
        n++;
        r.pc = vif.slot_pc[i];
        r.rvc = vif.slot_rvc[i];
        r.instr = r.rvc ? {16'h0, vif.slot_instr[i][15:0]} : vif.slot_instr[i];
        r.priv = vif.priv;
        r.rd_valid = vif.slot_rd_valid[i];
        r.rd = vif.slot_rd[i];
        r.rd_data = vif.slot_rd_data[i];
        if (vif.mem_valid && int'(vif.mem_slot) == i) begin
          r.st_valid = 1'b1;
          r.st_addr = vif.mem_addr;
          // Bytes above the access size carry no meaning on the trace.
          r.st_data  = vif.mem_data & ((vif.mem_size == 2'b11) ? '1 :
                                       (64'h1 << (8 << vif.mem_size)) - 1);
          r.st_size = vif.mem_size;
        end
        void'(out.try_put(r));
        if (keep_etrace) etrace_q.push_back(r);
      end
    end
    if (vif.mem_valid && int'(vif.mem_slot) >= n) error("store slot is not a retired slot");
    if (int'(vif.iretire) != n) error($sformatf("iretire %0d but %0d slots valid", vif.iretire, n));
    group_sizes[n]++;
    retired += n;
    if (n > 0) last_retire_cycle = cycles;
    if (vif.trap) begin
      wh_retire_t t = '{default: 0};
      t.trap = 1'b1;
      t.interrupt = vif.interrupt;
      t.cause = vif.cause;
      t.tval = vif.tval;
      t.pc = vif.trap_pc;
      t.priv = vif.priv;
      last_retire_cycle = cycles;
      void'(out.try_put(t));
      if (keep_etrace) etrace_q.push_back(t);
    end
  endfunction

  // One core cycle, called by the bench at each rising clock edge (a static process: no class
  // process wakes per cycle).
  function void tick();
    cycles++;
    if (vif.rst !== 1'b1 && vif.valid === 1'b1) sample ();
  endfunction

endclass
