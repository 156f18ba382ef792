// Commit trace of the stub core: steps its own reference model over the program and drives
// the trace port with 0..CommitWidth retirements a cycle (a random count), ending a group at
// a trap (the trap is reported with the retirements before it), at a privilege change and
// at a second store. Stops
// after the store to tohost.
module wh_stub_trace
  import wh_model_pkg::*;
  import wh_dv_pkg::*;
  import wh_cfg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_i,
    output logic                         trace_valid_o,
    output logic [            2:0]       trace_iretire_o,
    output logic                         trace_trap_o,
    output logic                         trace_interrupt_o,
    output logic [            4:0]       trace_cause_o,
    output logic [           63:0]       trace_tval_o,
    output logic [           63:0]       trace_trap_pc_o,
    output logic [            1:0]       trace_priv_o,
    output logic [CommitWidth-1:0]       trace_slot_valid_o,
    output logic [CommitWidth-1:0][63:0] trace_slot_pc_o,
    output logic [CommitWidth-1:0][31:0] trace_slot_instr_o,
    output logic [CommitWidth-1:0]       trace_slot_rvc_o,
    output logic [CommitWidth-1:0][ 3:0] trace_slot_itype_o,
    output logic [CommitWidth-1:0]       trace_slot_rd_valid_o,
    output logic [CommitWidth-1:0][ 4:0] trace_slot_rd_o,
    output logic [CommitWidth-1:0][63:0] trace_slot_rd_data_o,
    output logic                         trace_mem_valid_o,
    output logic [            1:0]       trace_mem_slot_o,
    output logic [           63:0]       trace_mem_addr_o,
    output logic [           63:0]       trace_mem_data_o,
    output logic [            1:0]       trace_mem_size_o
);
  wh_sparse_mem mem = new();
  wh_rv_model model = new(mem);
  wh_program prog = new();
  bit finished;
  bit loaded;
  wh_retire_t pending;
  bit have_pending;

  initial begin
    string elf;
    string boot;
    string grouping = "on";
    string reason;
    int seed;
    void'($value$plusargs("boot=%s", boot));
    void'($value$plusargs("grouping=%s", grouping));
    if ($value$plusargs("random_seed=%d", seed)) begin
      wh_rand_program gen = new(mem);
      int len;
      void'($urandom(seed));
      if ($value$plusargs("random_len=%d", len)) gen.n_instr = len;
      loaded = prog.use_generated("random", gen.generate_program(), gen.TohostAddr, boot,
                                  grouping == "off", mem, reason);
    end else begin
      void'($value$plusargs("elf=%s", elf));
      loaded = prog.load(elf, boot, grouping == "off", mem, reason);
    end
    model.reset(prog.boot_addr);
  end

  always @(posedge clk_i) begin
    trace_valid_o <= 1'b0;
    trace_iretire_o <= '0;
    trace_trap_o <= 1'b0;
    trace_interrupt_o <= 1'b0;
    trace_slot_valid_o <= '0;
    trace_mem_valid_o <= 1'b0;
    if (!rst_i && loaded && !finished) begin
      int n;
      int want;
      bit store_seen;
      n = 0;
      want = $urandom % (CommitWidth + 1);
      store_seen = 1'b0;
      while (n < want && !finished) begin
        wh_retire_t r;
        if (have_pending) begin
          r = pending;
          have_pending = 1'b0;
        end else begin
          r = model.step();
        end
        if (r.trap) begin
          trace_valid_o <= 1'b1;
          trace_trap_o <= 1'b1;
          trace_interrupt_o <= r.interrupt;
          trace_cause_o <= r.cause;
          trace_tval_o <= r.tval;
          trace_trap_pc_o <= r.pc;
          trace_priv_o <= r.priv;
          break;
        end
        if (r.st_valid && store_seen) begin
          pending = r;
          have_pending = 1'b1;
          break;
        end
        trace_valid_o <= 1'b1;
        trace_priv_o <= r.priv;
        trace_slot_valid_o[n] <= 1'b1;
        trace_slot_pc_o[n] <= r.pc;
        trace_slot_instr_o[n] <= r.instr;
        trace_slot_rvc_o[n] <= r.rvc;
        trace_slot_itype_o[n] <= '0;
        trace_slot_rd_valid_o[n] <= r.rd_valid;
        trace_slot_rd_o[n] <= r.rd;
        trace_slot_rd_data_o[n] <= r.rd_data;
        if (r.st_valid) begin
          store_seen = 1'b1;
          trace_mem_valid_o <= 1'b1;
          trace_mem_slot_o  <= 2'(n);
          trace_mem_addr_o  <= r.st_addr;
          trace_mem_data_o  <= r.st_data;
          trace_mem_size_o  <= r.st_size;
          if (prog.is_tohost_store(r)) finished = 1'b1;
        end
        n++;
        // A group retires in one privilege: it ends after an xRET.
        if (model.csr.priv != r.priv) break;
      end
      trace_iretire_o <= 3'(n);
    end
  end
endmodule
