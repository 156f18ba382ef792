// Unit bench of wh_exec. The bench plays the scheduler, the ROB, the LSU and the CSR file
// around the execute block: it generates a random program of single operations, macro-op
// pairs (ALU, branch and store tails), branches, multiplies, divides, loads, stores and CSR
// accesses over physical registers, issues each operation at the earliest cycle the wakeup
// contract allows, and checks every output of the block against its own model:
//   complete_o per port and cycle, register values through the trace read ports, agu_o
//   operands (memory ports in RR, store tails in the tail's EX), csr_o requests, wakeup_o
//   broadcasts, br_kill/redirect/bp_update from the oldest mispredict, the perf events, and
//   the absence of any completion of an operation killed by br_kill or flush_all.
// Issue timing (RR cycle r of the producer, earliest RR of a consumer): ALU, branch link and
// pair results r+2 (a pair tail's value reaches the consumer through the EX bypass or, on a
// memory port, the tail forward), multiply r+4, CSR r+3, divide two cycles after its
// observed broadcast, load r+5 (the LSU model writes back in r+4).
module tb_exec;
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_exec_pkg::*;
  import tb_exec_ref_pkg::*;
  import tb_exec_inst_pkg::*;
  import tb_ckpt_pool_pkg::*;

  localparam longint NumCycles = 30000;
  localparam longint Watchdog = NumCycles + 5000;
  localparam int Window = 8;
  localparam int InitRegs = 16;
  localparam int LiveTarget = (PhysRegs > 64) ? 40 : 20;
  localparam int LoadLatency = 4;  // RR to load write-back
  localparam int DivTimeout = 90;  // RR to tag broadcast, longest divide
  localparam int ChainOps = 200;  // instructions per dependence-chain measurement

  // Producer classes, for the bypass coverage counts.
  typedef enum int {
    PkInit,
    PkAlu,
    PkHead,
    PkTail,
    PkLink,
    PkMul,
    PkDiv,
    PkCsr,
    PkLoad
  } prod_kind_e;

  typedef struct packed {
    logic     valid;
    rob_id_t  rob_id;
    ckpt_t    ckpt;
    xlen_t    next_pc;
    ftq_idx_t ftq_idx;
    logic     taken;
    br_kind_e kind;
  } exp_kill_t;

  typedef struct packed {
    logic     valid;
    xlen_t    pc;
    ftq_idx_t ftq_idx;
    br_kind_e kind;
    logic     taken;
    xlen_t    target;
    logic     mispredict;
  } exp_update_t;

  typedef struct {
    preg_t       preg;
    xlen_t       value;
    longint      written;  // cycle of the register-file write
    tb_exec_inst inst;
  } reg_check_t;

  // ---------------------------------------------------------------------------------------
  // Design under test and its interfaces
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst;

  wh_issue_if issue ();
  wh_agu_if agu ();
  wh_regwrite_if #(.N(2)) ldwb ();
  wh_complete_if #(.N(4)) complete ();
  wh_wakeup_if #(.N(1)) wakeup ();
  wh_flush_if flush ();
  wh_redirect_if redirect ();
  wh_bp_update_if bp_update ();
  wh_csr_if csr ();
  wh_prf_read_if #(.N(2)) sfence_rd ();
  wh_perf_if perf ();

  wh_exec dut (
      .clk_i      (clk),
      .rst_i      (rst),
      .issue_i    (issue),
      .agu_o      (agu),
      .ldwb_i     (ldwb),
      .complete_o (complete),
      .wakeup_o   (wakeup),
      .flush_o    (flush),
      .redirect_o (redirect),
      .bp_update_o(bp_update),
      .csr_o      (csr),
      .sfence_rd_i(sfence_rd),
      .perf_o     (perf)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CSR file model: the read value is a function of the address; one address is illegal.
  localparam csr_addr_t IllegalCsr = 12'h7ff;

  function automatic xlen_t csr_value(csr_addr_t addr);
    return {40'hc5_a000_0000, 12'h0, addr} ^ 64'h0123_4567_0000_0000;
  endfunction

  always_comb begin
    csr.rdata   = csr_value(csr.addr);
    csr.illegal = csr.valid && (csr.addr == IllegalCsr);
  end

  // Memory model of the LSU: the loaded doubleword is a function of the address.
  function automatic xlen_t mem_value(xlen_t addr);
    return (addr * 64'h9e37_79b9_7f4a_7c15) ^ 64'h0000_1234_5678_9abc;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------
  longint cycle;
  int errors;
  xlen_t pval[PhysRegs];
  longint pready[PhysRegs];  // earliest RR cycle of a consumer
  int pstate[PhysRegs];  // 0 free, 1 live, 2 killed producer
  int preaders[PhysRegs];  // generated, not yet issued readers
  longint plast_read[PhysRegs];
  int pchecks[PhysRegs];  // pending value checks
  prod_kind_e pkind[PhysRegs];
  int live_regs[$];
  tb_exec_inst window[$];
  tb_exec_inst inflight[$];
  tb_exec_inst rob[$];
  reg_check_t checks[$];
  exp_kill_t exp_kill[longint];
  exp_update_t exp_update[longint];
  br_mask_t exp_kill_mask[longint];
  br_mask_t exp_resolve_mask[longint];
  int exp_resolved[longint];
  logic flush_at[longint];
  reg_check_t trace_exp[longint][$];  // checked in the register file's contents
  reg_check_t port_exp[longint][$];  // checked through the SFENCE.VMA read port (MDU idle)
  int cnt_port_checks;
  longint lane_busy[3];  // RR cycle in which ALU0, ALU1 or BRU holds a tail
  bit mem0_taken[longint];  // RR cycles of MEM0 taken by a store tail
  logic mdu_blocked_prev;  // port_block[3] in the previous cycle
  logic div_busy_prev;  // div_busy in the previous cycle
  longint div_rr_last = -10;  // RR cycle of the last divide issued
  longint div_free_at = -10;  // first cycle with div_busy low after a busy one
  logic [1:0] mem_blocked_prev;
  rob_id_t next_rob;
  xlen_t next_pc;
  logic csr_pending;  // a CSR is generated and not yet complete
  logic csr_wanted;  // dispatch held until the machine is empty
  logic generating;
  int rob_count;
  bit debug;
  int chain_mode;  // 0 random program, 1 chain of adds, 2 chain of pairs

  // Coverage of the scenarios the bench must reach.
  int cnt_issued;
  int cnt_completed;
  int cnt_pairs[3];  // ALU, branch, store tails
  int cnt_rr_bypass;  // consumer at the earliest cycle of a single-cycle producer
  int cnt_ex_bypass;  // consumer of a pair tail at the earliest cycle
  int cnt_tail_fwd;  // memory consumer of a pair tail at the earliest cycle
  int cnt_mul_bypass;
  int cnt_mispredicts;
  int cnt_tail_mispredicts;
  int cnt_multi_resolve;
  int cnt_kills_rr;  // operations issued into RR in a br_kill cycle
  int cnt_flushes;
  int cnt_divs;
  int cnt_bru_alu;  // single ALU operations executed on the BRU port
  int cnt_bru_pair;  // pairs executed on the BRU port
  int cnt_mul_in_div;  // multiplies issued while the divider is busy
  int cnt_div_wait;  // cycles a divide result waited for a multiply to leave write-back
  int cnt_div_next;  // divides issued one cycle after the divider became free
  int cnt_csrs;
  int cnt_trace_checks;
  int cnt_resets;
  // Branch-mask scenarios
  int cnt_kill_with_resolve;  // a broadcast with both a kill and a resolve
  int cnt_resolve_dropped;  // a correct resolution killed by a mispredict of its cycle
  int cnt_resolve_mul;  // a resolve of a bit a multiply in flight holds
  int cnt_resolve_div;  // a resolve of a bit the divide in the divider holds
  int cnt_ws_branch_kill;  // a pair with a branch tail killed while the tail waits
  int cnt_kill_div_dead;  // a kill of the divide in the divider
  int cnt_kill_div_live;  // a kill of a younger branch while the divider iterates
  int cnt_reuse_kill;  // a kill by a reused checkpoint an older survivor held at rename
  int cnt_stale_mask;  // operations issued with the previous cycle's resolved bits
  int cnt_no_ckpt;  // resolutions of a JAL without a checkpoint
  bit stale_sched;  // the scheduler's grant register did not apply the last broadcast
  tb_ckpt_pool ckpts;
  tb_exec_inst ckpt_owner[BranchCkpts];
  real chain_ipc_single;
  real chain_ipc_pair;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic rob_id_t rob_inc(rob_id_t id);
    rob_id_t n;
    n = id;
    if (id.idx == RobIdxWidth'(RobEntries - 1)) begin
      n.idx  = '0;
      n.wrap = !id.wrap;
    end else begin
      n.idx = id.idx + 1'b1;
    end
    return n;
  endfunction

  function automatic logic killed_by(rob_id_t id, exp_kill_t k);
    return k.valid && rob_younger(id, k.rob_id);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register allocation
  // ---------------------------------------------------------------------------------------
  function automatic int alloc_reg();
    int free_regs[$];
    for (int p = 0; p < PhysRegs; p++) begin
      if (pstate[p] == 0) free_regs.push_back(p);
    end
    if (free_regs.size() == 0) return -1;
    return free_regs[$urandom_range(free_regs.size()-1)];
  endfunction

  // A source: mostly one of the newest live registers, so that dependences are short.
  function automatic int pick_source();
    int n;
    n = live_regs.size();
    if ($urandom_range(9) < 6) begin
      return live_regs[n-1-$urandom_range((n>4)?3 : n-1)];
    end
    return live_regs[$urandom_range(n-1)];
  endfunction

  function automatic exec_uop_t with_source(exec_uop_t u, int which, bit allow_x0);
    int p;
    if ((allow_x0 && $urandom_range(15) == 0) || live_regs.size() == 0) begin
      if (which == 1) u.rs1_valid = 1'b0;
      else u.rs2_valid = 1'b0;
      return u;
    end
    p = pick_source();
    preaders[p]++;
    if (which == 1) begin
      u.rs1_valid = 1'b1;
      u.rs1_preg  = preg_t'(p);
    end else begin
      u.rs2_valid = 1'b1;
      u.rs2_preg  = preg_t'(p);
    end
    return u;
  endfunction

  function automatic exec_uop_t with_dest(exec_uop_t u);
    int p;
    p = alloc_reg();
    u.rd_valid = 1'b1;
    u.rd_preg = preg_t'(p);
    pstate[p] = 1;
    pready[p] = longint'(1) << 60;
    live_regs.push_back(p);
    return u;
  endfunction

  function automatic logic [31:0] imm12();
    return {{20{1'b0}}, 12'($urandom)} ^ ({$urandom_range(1)} ? 32'hffff_f000 : 32'h0);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Program generation
  // ---------------------------------------------------------------------------------------
  function automatic exec_uop_t base_uop(fu_e fu, op_e op);
    exec_uop_t u;
    u         = '0;
    u.fu      = fu;
    u.op      = op;
    u.pc      = next_pc;
    u.is_rvc  = ($urandom_range(3) == 0);
    u.rob_id  = next_rob;
    u.ftq_idx = ftq_idx_t'($urandom);
    u.ckpt    = ckpt_t'($urandom);
    u.br_mask = ckpts.mask();
    next_pc   = next_pc + (u.is_rvc ? 2 : 4);
    next_rob  = rob_inc(next_rob);
    return u;
  endfunction

  function automatic exec_uop_t gen_alu(bit need_rd);
    exec_uop_t u;
    op_e       ops[12];
    op_e       op;
    ops = '{
        OP_ADD,
        OP_SUB,
        OP_SLL,
        OP_SLT,
        OP_SLTU,
        OP_XOR,
        OP_SRL,
        OP_SRA,
        OP_OR,
        OP_AND,
        OP_LUI,
        OP_AUIPC
    };
    op = ops[$urandom_range(11)];
    u = base_uop(FU_ALU, op);
    if (op == OP_LUI || op == OP_AUIPC) begin
      u.src2_imm = 1'b1;
      u.src1_pc  = (op == OP_AUIPC);
      u.imm      = {20'($urandom), 12'h0};
    end else begin
      u = with_source(u, 1, 1'b1);
      u.is_word = (op inside {OP_ADD, OP_SUB, OP_SLL, OP_SRL, OP_SRA}) && $urandom_range(1);
      if ($urandom_range(2) == 0) begin
        u.src2_imm = 1'b1;
        u.imm      = (op inside {OP_SLL, OP_SRL, OP_SRA}) ? 32'($urandom_range(63)) : imm12();
      end else begin
        u = with_source(u, 2, 1'b1);
      end
    end
    if (need_rd || $urandom_range(15) != 0) u = with_dest(u);
    return u;
  endfunction

  // Every branch that can mispredict owns a checkpoint; now and then a JAL takes none (it is
  // then predicted right). The caller makes sure a checkpoint is free.
  function automatic exec_uop_t take_ckpt(exec_uop_t u);
    int c;
    if (u.op == OP_JAL && $urandom_range(2) == 0) begin
      u.has_ckpt = 1'b0;
      return u;
    end
    c = ckpts.alloc(cycle);
    if (c < 0) begin
      $display("ERROR cycle %0d: bench generated a branch without a free checkpoint", cycle);
      errors++;
      c = 0;
    end
    u.has_ckpt = 1'b1;
    u.ckpt     = ckpt_t'(c);
    return u;
  endfunction

  function automatic exec_uop_t gen_branch_uop(bit conditional);
    exec_uop_t u;
    op_e       conds[6];
    conds = '{OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU};
    if (conditional || $urandom_range(2) != 0) begin
      u         = base_uop(FU_BRU, conds[$urandom_range(5)]);
      u.imm     = {{19{1'b0}}, 12'($urandom), 1'b0} ^ ({$urandom_range(1)} ? 32'hffff_e000 : 0);
      u.br_kind = BR_COND;
      return take_ckpt(u);
    end
    if ($urandom_range(1)) begin
      u         = base_uop(FU_BRU, OP_JAL);
      u.imm     = {{11{1'b0}}, 20'($urandom), 1'b0};
      u.src1_pc = 1'b1;
    end else begin
      u          = base_uop(FU_BRU, OP_JALR);
      u.imm      = imm12();
      u.src2_imm = 1'b1;
      u          = with_source(u, 1, 1'b0);
    end
    unique case ($urandom_range(
        3
    ))
      0: u.br_kind = BR_NONE;
      1: u.br_kind = BR_CALL;
      2: u.br_kind = BR_RET;
      default: u.br_kind = (u.op == OP_JAL) ? BR_JUMP : BR_INDIR;
    endcase
    if ($urandom_range(3) != 0) u = with_dest(u);
    return take_ckpt(u);
  endfunction

  // One link of a dependence chain: rd = (newest register) + 1.
  function automatic exec_uop_t gen_chain_add();
    exec_uop_t u;
    int        p;
    u           = base_uop(FU_ALU, OP_ADD);
    p           = live_regs[live_regs.size()-1];
    u.rs1_valid = 1'b1;
    u.rs1_preg  = preg_t'(p);
    preaders[p]++;
    u.src2_imm = 1'b1;
    u.imm      = 32'd1;
    return with_dest(u);
  endfunction

  function automatic tb_exec_inst gen_inst(bit csr);
    tb_exec_inst i;
    int          r;
    i = new();
    i.gen_cycle = cycle;
    r = $urandom_range(99);
    // Without a free checkpoint no branch is renamed: a single ALU operation instead.
    if (ckpts.full(cycle) && r >= 52 && r < 66) r = 0;
    if (chain_mode == 1) begin
      i.kind = IkAlu;
      i.head = gen_chain_add();
    end else if (chain_mode == 2) begin
      i.kind               = IkPair;
      i.head               = gen_chain_add();
      i.tail               = base_uop(FU_ALU, OP_ADD);
      i.tail.rs1_valid     = 1'b1;
      i.tail.rs1_preg      = i.head.rd_preg;
      i.tail.rs1_from_head = 1'b1;
      i.tail.src2_imm      = 1'b1;
      i.tail.imm           = 32'd1;
      i.tail               = with_dest(i.tail);
    end else if (csr) begin
      // CSR access: alone in the machine, nothing generated after it until it completes.
      op_e             csr_ops[3];
      csr_addr_t       addrs  [4];
      logic      [4:0] uimm;
      csr_ops = '{OP_CSRRW, OP_CSRRS, OP_CSRRC};
      addrs   = '{CSR_MSCRATCH, CSR_MWHCTL, CSR_SATP, IllegalCsr};
      i.kind  = IkCsr;
      i.head  = base_uop(FU_CSR, csr_ops[$urandom_range(2)]);
      uimm    = ($urandom_range(3) == 0) ? 5'd0 : 5'($urandom);
      i.head.imm = {15'b0, uimm, addrs[$urandom_range(3)]};
      if ($urandom_range(1)) i.head.src2_imm = 1'b1;
      else i.head = with_source(i.head, 1, 1'b1);
      if ($urandom_range(3) != 0) i.head = with_dest(i.head);
      csr_pending = 1'b1;
    end else if (r < 30) begin
      i.kind = IkAlu;
      i.head = gen_alu(1'b0);
    end else if (r < 52) begin
      int t;
      i.kind = IkPair;
      i.head = gen_alu(1'b1);
      t = $urandom_range(3);
      if (t == 2 && ckpts.full(cycle)) t = 0;
      if (t < 2) begin
        i.tail = gen_alu(1'b1);
        if (i.tail.op inside {OP_LUI, OP_AUIPC}) begin
          i.tail.op      = OP_ADD;
          i.tail.src1_pc = 1'b0;
          i.tail.imm     = imm12();
        end
      end else if (t == 2) begin
        i.tail = gen_branch_uop(1'b1);
        i.tail = with_source(i.tail, 1, 1'b1);
        i.tail = with_source(i.tail, 2, 1'b1);
      end else begin
        i.tail          = base_uop(FU_ST, OP_STORE);
        i.tail.imm      = imm12();
        i.tail.mem_size = MEM_D;
        i.tail          = with_source(i.tail, 1, 1'b0);
        i.tail          = with_source(i.tail, 2, 1'b1);
      end
      // One or both operands of the tail come from the head.
      unique case ($urandom_range(
          9
      ))
        0, 1, 2, 3, 4, 5: begin
          if (i.tail.rs1_valid) preaders[i.tail.rs1_preg]--;
          i.tail.rs1_valid     = 1'b1;
          i.tail.rs1_preg      = i.head.rd_preg;
          i.tail.rs1_from_head = 1'b1;
          i.tail.src1_pc       = 1'b0;
        end
        6, 7, 8: begin
          if (i.tail.rs2_valid && !i.tail.src2_imm) preaders[i.tail.rs2_preg]--;
          i.tail.rs2_valid     = 1'b1;
          i.tail.rs2_preg      = i.head.rd_preg;
          i.tail.rs2_from_head = 1'b1;
          i.tail.src2_imm      = 1'b0;
        end
        default: begin
          if (i.tail.rs1_valid) preaders[i.tail.rs1_preg]--;
          if (i.tail.rs2_valid && !i.tail.src2_imm) preaders[i.tail.rs2_preg]--;
          i.tail.rs1_valid     = 1'b1;
          i.tail.rs1_preg      = i.head.rd_preg;
          i.tail.rs1_from_head = 1'b1;
          i.tail.rs2_valid     = 1'b1;
          i.tail.rs2_preg      = i.head.rd_preg;
          i.tail.rs2_from_head = 1'b1;
          i.tail.src1_pc       = 1'b0;
          i.tail.src2_imm      = 1'b0;
        end
      endcase
      // An external operand that names the head's register is the head's result too.
      if (i.tail.rs1_valid && !i.tail.rs1_from_head && !i.tail.src1_pc &&
          i.tail.rs1_preg == i.head.rd_preg) begin
        preaders[i.tail.rs1_preg]--;
        i.tail.rs1_from_head = 1'b1;
      end
      if (i.tail.rs2_valid && !i.tail.rs2_from_head && !(i.tail.src2_imm && i.tail.fu == FU_ALU) &&
          i.tail.rs2_preg == i.head.rd_preg) begin
        preaders[i.tail.rs2_preg]--;
        i.tail.rs2_from_head = 1'b1;
      end
    end else if (r < 66) begin
      i.kind = IkBru;
      i.head = gen_branch_uop(1'b0);
      if (i.head.op inside {OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU}) begin
        i.head = with_source(i.head, 1, 1'b1);
        i.head = with_source(i.head, 2, 1'b1);
      end
    end else if (r < 75) begin
      op_e mops[4];
      mops = '{OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU};
      i.kind = IkMul;
      i.head = base_uop(FU_MUL, mops[$urandom_range(3)]);
      i.head.is_word = (i.head.op == OP_MUL) && $urandom_range(1);
      i.head = with_source(i.head, 1, 1'b1);
      i.head = with_source(i.head, 2, 1'b1);
      i.head = with_dest(i.head);
    end else if (r < 78) begin
      op_e dops[4];
      dops = '{OP_DIV, OP_DIVU, OP_REM, OP_REMU};
      i.kind = IkDiv;
      i.head = base_uop(FU_DIV, dops[$urandom_range(3)]);
      i.head.is_word = $urandom_range(1);
      i.head = with_source(i.head, 1, 1'b1);
      i.head = with_source(i.head, 2, 1'b1);
      i.head = with_dest(i.head);
    end else if (r < 90) begin
      i.kind = IkLoad;
      i.head = base_uop(FU_LD, OP_LOAD);
      i.head.imm = imm12();
      i.head.mem_size = MEM_D;
      i.head = with_source(i.head, 1, 1'b1);
      i.head = with_dest(i.head);
    end else begin
      i.kind = IkStore;
      i.head = base_uop(FU_ST, OP_STORE);
      i.head.imm = imm12();
      i.head.mem_size = MEM_D;
      i.head = with_source(i.head, 1, 1'b1);
      i.head = with_source(i.head, 2, 1'b1);
    end
    if (i.kind == IkBru && i.head.has_ckpt) i.ckpt_id = i.head.ckpt;
    if (i.tail_is_branch() && i.tail.has_ckpt) i.ckpt_id = i.tail.ckpt;
    if (i.ckpt_id >= 0) ckpt_owner[i.ckpt_id] = i;
    i.head_mask_prev = i.head.br_mask;
    i.tail_mask_prev = i.tail.br_mask;
    i.orig_mask      = (i.kind == IkPair) ? i.tail.br_mask : i.head.br_mask;
    return i;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Issue: model values at the register-read cycle
  // ---------------------------------------------------------------------------------------
  function automatic xlen_t src_value(logic valid, preg_t p);
    return valid ? pval[p] : '0;
  endfunction

  function automatic bit sources_ready(exec_uop_t u, bit is_tail);
    if (u.rs1_valid && !(is_tail && u.rs1_from_head) && pready[u.rs1_preg] > cycle) return 0;
    if (u.rs2_valid && !(is_tail && u.rs2_from_head) && pready[u.rs2_preg] > cycle &&
        !(u.src2_imm && u.fu == FU_ALU)) begin
      return 0;
    end
    return 1;
  endfunction

  function automatic bit reads_reg(exec_uop_t u, int which);
    if (which == 1) return u.rs1_valid && !(u.src1_pc && u.fu == FU_ALU);
    return u.rs2_valid && !(u.src2_imm && u.fu == FU_ALU);
  endfunction

  // Counts a consumer issued at the earliest cycle its producer allows.
  function automatic void count_bypass(exec_uop_t u, bit is_tail, bit mem_port);
    for (int s = 1; s <= 2; s++) begin
      preg_t p;
      bit    from_head;
      p = (s == 1) ? u.rs1_preg : u.rs2_preg;
      from_head = is_tail && ((s == 1) ? u.rs1_from_head : u.rs2_from_head);
      if (reads_reg(u, s) && !from_head && pready[p] == cycle) begin
        unique case (pkind[p])
          PkAlu, PkHead, PkLink: cnt_rr_bypass++;
          PkTail:
          if (mem_port) cnt_tail_fwd++;
          else cnt_ex_bypass++;
          PkMul: cnt_mul_bypass++;
          default: ;
        endcase
      end
    end
  endfunction

  function automatic void release_sources(exec_uop_t u, bit is_tail, longint last_read);
    for (int s = 1; s <= 2; s++) begin
      preg_t p;
      bit    from_head;
      p = (s == 1) ? u.rs1_preg : u.rs2_preg;
      from_head = is_tail && ((s == 1) ? u.rs1_from_head : u.rs2_from_head);
      if (((s == 1) ? u.rs1_valid : (u.rs2_valid && !(u.src2_imm && u.fu == FU_ALU))) &&
          !from_head) begin
        preaders[p]--;
        if (plast_read[p] < last_read) plast_read[p] = last_read;
      end
    end
  endfunction

  function automatic void write_reg(exec_uop_t u, xlen_t value, longint ready, longint written,
                                    prod_kind_e kind, tb_exec_inst inst);
    if (!u.rd_valid) return;
    pval[u.rd_preg]   = value;
    pready[u.rd_preg] = ready;
    pkind[u.rd_preg]  = kind;
    if (written >= 0) begin
      checks.push_back('{u.rd_preg, value, written, inst});
      pchecks[u.rd_preg]++;
    end
  endfunction

  // Branch decision and prediction for a branch executed by the BRU or as a tail.
  function automatic exec_uop_t resolve_branch(tb_exec_inst i, exec_uop_t u, xlen_t a, xlen_t b);
    xlen_t imm;
    xlen_t fall;
    imm       = sx32(u.imm);
    fall      = u.pc + (u.is_rvc ? 2 : 4);
    i.taken   = ref_taken(u.op, a, b);
    i.target  = ref_target(u.op, a, u.pc, imm);
    i.next_pc = i.taken ? i.target : fall;
    // The bench's predictor is right most of the time, and always for a branch without a
    // checkpoint.
    if (!u.has_ckpt || $urandom_range(5) != 0) begin
      u.pred_taken  = i.taken;
      u.pred_target = i.taken ? i.target : (($urandom_range(1)) ? i.target : {$urandom, $urandom});
    end else begin
      u.pred_taken  = $urandom_range(1);
      u.pred_target = $urandom_range(1) ? i.target : (i.target ^ (64'h4 << $urandom_range(20)));
    end
    i.mispredict = (i.taken != u.pred_taken) || (i.taken && (i.target != u.pred_target));
    if (u.op inside {OP_JAL, OP_JALR}) begin
      i.rep_kind = (u.br_kind == BR_NONE) ? ((u.op == OP_JAL) ? BR_JUMP : BR_INDIR) : u.br_kind;
    end else begin
      i.rep_kind = BR_COND;
    end
    return u;
  endfunction

  function automatic void issue_inst(tb_exec_inst i, int port);
    xlen_t a;
    xlen_t b;
    i.port   = port;
    i.rr     = cycle;
    i.issued = 1'b1;
    cnt_issued++;
    if (port == 2 && i.kind == IkAlu) cnt_bru_alu++;
    if (i.kind == IkMul && div_busy_prev) cnt_mul_in_div++;
    if (i.kind == IkDiv) begin
      if (div_free_at == cycle - 1) cnt_div_next++;
      div_rr_last = cycle;
    end
    count_bypass(i.head, 1'b0, port >= 4);
    if (i.kind == IkPair) count_bypass(i.tail, 1'b1, 1'b0);
    i.head_rs1 = src_value(i.head.rs1_valid, i.head.rs1_preg);
    i.head_rs2 = src_value(i.head.rs2_valid, i.head.rs2_preg);
    unique case (i.kind)
      IkAlu, IkPair: begin
        a = i.head.src1_pc ? i.head.pc : i.head_rs1;
        b = i.head.src2_imm ? sx32(i.head.imm) : i.head_rs2;
        i.head_value = ref_alu(i.head.op, i.head.is_word, a, b, i.head.pc);
        write_reg(i.head, i.head_value, cycle + 2, cycle + 2, (i.kind == IkPair) ? PkHead : PkAlu,
                  i);
        if (i.kind == IkPair) begin
          i.tail_rs1 = i.tail.rs1_from_head ? i.head_value :
              src_value(i.tail.rs1_valid, i.tail.rs1_preg);
          i.tail_rs2 = i.tail.rs2_from_head ? i.head_value :
              src_value(i.tail.rs2_valid, i.tail.rs2_preg);
          unique case (i.tail.fu)
            FU_ALU: begin
              a = i.tail.src1_pc ? i.tail.pc : i.tail_rs1;
              b = i.tail.src2_imm ? sx32(i.tail.imm) : i.tail_rs2;
              i.tail_value = ref_alu(i.tail.op, i.tail.is_word, a, b, i.tail.pc);
              write_reg(i.tail, i.tail_value, cycle + 2, cycle + 3, PkTail, i);
              cnt_pairs[0]++;
            end
            FU_BRU: begin
              i.tail = resolve_branch(i, i.tail, i.tail_rs1, i.tail_rs2);
              cnt_pairs[1]++;
            end
            default: cnt_pairs[2]++;
          endcase
          lane_busy[port] = cycle + 1;
          if (port == 2) cnt_bru_pair++;
          if (i.tail.fu == FU_ST) mem0_taken[cycle+2] = 1'b1;
        end
      end
      IkBru: begin
        i.head = resolve_branch(i, i.head, i.head_rs1, i.head_rs2);
        i.head_value = i.head.pc + (i.head.is_rvc ? 2 : 4);
        write_reg(i.head, i.head_value, cycle + 2, cycle + 2, PkLink, i);
      end
      IkMul: begin
        i.head_value = ref_mul(i.head.op, i.head.is_word, i.head_rs1, i.head_rs2);
        write_reg(i.head, i.head_value, cycle + 4, cycle + 4, PkMul, i);
      end
      IkDiv: begin
        i.head_value = ref_div(i.head.op, i.head.is_word, i.head_rs1, i.head_rs2);
        // Ready and written once the broadcast is seen.
        write_reg(i.head, i.head_value, longint'(1) << 60, -1, PkDiv, i);
        cnt_divs++;
      end
      IkCsr: begin
        logic [4:0] uimm;
        uimm = i.head.imm[16:12];
        i.csr_wdata = i.head.src2_imm ? xlen_t'(uimm) : i.head_rs1;
        i.csr_write = (i.head.op == OP_CSRRW) || (i.head.src2_imm ? (uimm != 0) : i.head.rs1_valid);
        i.csr_illegal = i.head.imm[11:0] == IllegalCsr;
        i.head_value = csr_value(i.head.imm[11:0]);
        write_reg(i.head, i.head_value, cycle + 3, i.csr_illegal ? -1 : cycle + 2, PkCsr, i);
        cnt_csrs++;
      end
      IkLoad: begin
        i.head_value = mem_value(i.head_rs1 + sx32(i.head.imm));
        write_reg(i.head, i.head_value, cycle + LoadLatency + 1, cycle + LoadLatency, PkLoad, i);
      end
      default: ;
    endcase
    release_sources(i.head, 1'b0, cycle + 3);
    if (i.kind == IkPair) release_sources(i.tail, 1'b1, cycle + 3);
    inflight.push_back(i);
    if (debug) begin
      $display(
          "%0d: issue %s port %0d rob %0h op %s w%b rs1 %0d(%b) rs2 %0d(%b) imm %h rd %0d(%b) = %h",
          cycle, i.kind.name(), port, i.head.rob_id, i.head.op.name(), i.head.is_word,
          i.head.rs1_preg, i.head.rs1_valid, i.head.rs2_preg, i.head.rs2_valid, i.head.imm,
          i.head.rd_preg, i.head.rd_valid, i.head_value);
      if (i.kind == IkPair) begin
        $display("%0d:   tail rob %0h op %s w%b rs1 %0d(%b%b) rs2 %0d(%b%b) imm %h rd %0d(%b) = %h",
                 cycle, i.tail.rob_id, i.tail.op.name(), i.tail.is_word, i.tail.rs1_preg,
                 i.tail.rs1_valid, i.tail.rs1_from_head, i.tail.rs2_preg, i.tail.rs2_valid,
                 i.tail.rs2_from_head, i.tail.imm, i.tail.rd_preg, i.tail.rd_valid, i.tail_value);
      end
    end
  endfunction

  // Picks the operations for the RR stage of this cycle, oldest first.
  task automatic pick_ops(output tb_exec_inst picked[6]);
    bit port_used[6];
    bit store_tail_next;
    for (int p = 0; p < 6; p++) picked[p] = null;
    store_tail_next = 1'b0;
    foreach (window[w]) begin
      tb_exec_inst i;
      int          port;
      i = window[w];
      port = -1;
      if (i.gen_cycle + 2 > cycle || !sources_ready(i.head, 1'b0)) continue;
      if (i.kind == IkPair && !sources_ready(i.tail, 1'b1)) continue;
      unique case (i.kind)
        IkAlu, IkPair: begin
          for (int k = 0; k < 2; k++) begin
            if (port < 0 && !port_used[k] && lane_busy[k] != cycle) port = k;
          end
          // A single ALU operation or a pair without a store tail may also take the BRU port
          // (a waiting station there too; agu slot 0 takes store tails of ALU0 and ALU1 only).
          if (port < 0 && !port_used[2] && lane_busy[2] != cycle && !i.tail_is_store()) port = 2;
          // A store tail takes agu slot 0 two cycles later: one per cycle, MEM0 kept free.
          if (i.tail_is_store() && store_tail_next) port = -1;
        end
        // The BRU port is empty in the cycle after a pair there, as for the lanes.
        IkBru: port = (port_used[2] || lane_busy[2] == cycle) ? -1 : 2;
        IkMul: port = (port_used[3] || mdu_blocked_prev) ? -1 : 3;
        // A divide waits for the divider (div_busy, and the scheduler's own block in the
        // cycle after a divide's select), multiplies do not.
        IkDiv: begin
          if (!port_used[3] && !mdu_blocked_prev && !div_busy_prev && div_rr_last != cycle - 1) begin
            port = 3;
          end
        end
        IkCsr: begin
          if (inflight.size() == 0 && rob.size() == 1 && !mdu_blocked_prev) port = 3;
        end
        IkLoad: begin
          for (int m = 0; m < 2; m++) begin
            if (port < 0 && !port_used[4+m] && !mem_blocked_prev[m] &&
                !(m == 0 && mem0_taken.exists(
                    cycle
                ))) begin
              port = 4 + m;
            end
          end
        end
        default: begin
          if (!port_used[4] && !mem_blocked_prev[0] && !mem0_taken.exists(cycle)) port = 4;
        end
      endcase
      if (port >= 0) begin
        port_used[port] = 1'b1;
        picked[port] = i;
        if (i.tail_is_store()) store_tail_next = 1'b1;
      end
    end
    for (int p = 0; p < 6; p++) begin
      if (picked[p] != null) begin
        foreach (window[w]) begin
          if (window[w] == picked[p]) begin
            window.delete(w);
            break;
          end
        end
        issue_inst(picked[p], p);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Kills
  // ---------------------------------------------------------------------------------------
  // The checkpoint owned by an instruction's branch is free from the next cycle.
  function automatic void free_owned(int n);
    if (ckpt_owner[n] == null) return;
    ckpt_owner[n].ckpt_id = -1;
    ckpt_owner[n] = null;
    ckpts.free_ckpt(n, cycle);
  endfunction

  function automatic void kill_inst(tb_exec_inst i);
    i.killed = 1'b1;
    if (i.ckpt_id >= 0) free_owned(i.ckpt_id);
    foreach (live_regs[r]) begin
      if ((i.head.rd_valid && live_regs[r] == i.head.rd_preg) ||
          (i.kind == IkPair && i.tail.rd_valid && live_regs[r] == i.tail.rd_preg)) begin
        pstate[live_regs[r]] = 2;
      end
    end
    for (int r = live_regs.size() - 1; r >= 0; r--) begin
      if (pstate[live_regs[r]] == 2) live_regs.delete(r);
    end
    if (i.kind == IkCsr) csr_pending = 1'b0;
  endfunction

  function automatic void unissued_release(tb_exec_inst i);
    release_sources(i.head, 1'b0, cycle);
    if (i.kind == IkPair) release_sources(i.tail, 1'b1, cycle);
  endfunction

  function automatic void apply_kill(bit all, exp_kill_t k);
    for (int w = window.size() - 1; w >= 0; w--) begin
      if (all || killed_by(window[w].head.rob_id, k)) begin
        unissued_release(window[w]);
        kill_inst(window[w]);
        window.delete(w);
      end
    end
    foreach (inflight[f]) begin
      if (!inflight[f].killed && (all || killed_by(inflight[f].head.rob_id, k))) begin
        if (inflight[f].rr == cycle) cnt_kills_rr++;
        kill_inst(inflight[f]);
      end
    end
    for (int r = rob.size() - 1; r >= 0; r--) begin
      if (rob[r].killed) rob.delete(r);
    end
    if (!all) next_rob = rob_inc(k.rob_id);
  endfunction

  // Scenarios of a kill in this cycle, before it is applied.
  function automatic void count_kill_scenarios(exp_kill_t k);
    br_mask_t km;
    km = exp_kill_mask.exists(cycle) ? exp_kill_mask[cycle] : '0;
    foreach (inflight[f]) begin
      tb_exec_inst i;
      bit          dies;
      i = inflight[f];
      if (i.killed) continue;
      dies = killed_by(i.head.rob_id, k);
      if (dies && i.tail_is_branch() && i.rr + 1 == cycle) cnt_ws_branch_kill++;
      if (i.kind == IkDiv && i.rr + 1 < cycle && i.wake < 0) begin
        if (dies) cnt_kill_div_dead++;
        else cnt_kill_div_live++;
      end
      if (!dies && (i.orig_mask & km) != '0) cnt_reuse_kill++;
    end
  endfunction

  // The kill and resolve masks of this cycle: the checkpoints they name are free from the next
  // cycle, and the resolved bits leave every mask.
  function automatic void apply_broadcast();
    br_mask_t km;
    br_mask_t rm;
    km = exp_kill_mask.exists(cycle) ? exp_kill_mask[cycle] : '0;
    rm = exp_resolve_mask.exists(cycle) ? exp_resolve_mask[cycle] : '0;
    foreach (inflight[f]) begin
      tb_exec_inst i;
      i = inflight[f];
      if (i.killed || (i.head.br_mask & rm) == '0) continue;
      if (i.kind == IkMul && i.rr + 1 <= cycle && cycle <= i.rr + 4) cnt_resolve_mul++;
      if (i.kind == IkDiv && i.rr + 1 < cycle && (i.wake < 0 || cycle <= i.wake + 1)) begin
        cnt_resolve_div++;
      end
    end
    for (int n = 0; n < BranchCkpts; n++) begin
      if (km[n] || rm[n]) free_owned(n);
    end
    foreach (window[w]) window[w].resolve(rm);
    foreach (inflight[f]) inflight[f].resolve(rm);
  endfunction

  // Resolution slot of a branch tail executed on port p (ALU0, ALU1 or BRU).
  function automatic int tail_res_slot(int p);
    return (p == 2) ? 0 : 1 + p;
  endfunction

  // Resolutions of this cycle (EX of BRU operations and branch tails), in training order.
  task automatic resolve_cycle();
    tb_exec_inst res    [3];
    tb_exec_inst oldest;
    int          n;
    n = 0;
    for (int r = 0; r < 3; r++) res[r] = null;
    foreach (inflight[f]) begin
      tb_exec_inst i;
      i = inflight[f];
      if (i.killed) continue;
      if (i.kind == IkBru && i.rr + 1 == cycle) res[0] = i;
      // A branch tail resolves on its port: BRU's in the BRU slot (the port is empty in the
      // cycle after a pair, so no BRU operation is in EX beside it), a lane's in the lane's.
      if (i.tail_is_branch() && i.rr + 2 == cycle) res[tail_res_slot(i.port)] = i;
    end
    oldest = null;
    for (int r = 0; r < 3; r++) begin
      if (res[r] == null) continue;
      n++;
      if (res[r].mispredict && (oldest == null || rob_younger(
              oldest.last_id(), res[r].last_id()
          ))) begin
        oldest = res[r];
      end
    end
    if (n > 1) cnt_multi_resolve++;
    exp_resolved[cycle+1] = flush_at[cycle] ? 0 : n;
    exp_kill[cycle+1] = '0;
    exp_update[cycle+1] = '0;
    exp_kill_mask[cycle+1] = '0;
    exp_resolve_mask[cycle+1] = '0;
    if (flush_at[cycle] || n == 0) return;
    // Kill mask: every mispredict of the cycle; resolve mask: the checkpointed branches
    // resolved as predicted that are not younger than a mispredict of the cycle.
    for (int r = 0; r < 3; r++) begin
      exec_uop_t ur;
      bit        dead;
      if (res[r] == null) continue;
      ur = (res[r].kind == IkPair) ? res[r].tail : res[r].head;
      if (res[r].mispredict) begin
        exp_kill_mask[cycle+1] |= br_mask_t'(1) << ur.ckpt;
        continue;
      end
      dead = 1'b0;
      for (int q = 0; q < 3; q++) begin
        if (res[q] != null && res[q].mispredict && rob_younger(ur.rob_id, res[q].last_id())) begin
          dead = 1'b1;
        end
      end
      if (ur.has_ckpt && !dead) exp_resolve_mask[cycle+1] |= br_mask_t'(1) << ur.ckpt;
      if (ur.has_ckpt && dead) cnt_resolve_dropped++;
      if (!ur.has_ckpt) cnt_no_ckpt++;
    end
    if (exp_kill_mask[cycle+1] != '0 && exp_resolve_mask[cycle+1] != '0) cnt_kill_with_resolve++;
    if (oldest != null) begin
      exec_uop_t u;
      u = (oldest.kind == IkPair) ? oldest.tail : oldest.head;
      exp_kill[cycle+1] = '{
          1'b1,
          u.rob_id,
          u.ckpt,
          oldest.next_pc,
          u.ftq_idx,
          oldest.taken,
          oldest.rep_kind
      };
      cnt_mispredicts++;
      if (oldest.kind == IkPair) cnt_tail_mispredicts++;
    end else begin
      for (int r = 0; r < 3 && oldest == null; r++) oldest = res[r];
    end
    begin
      exec_uop_t u;
      u = (oldest.kind == IkPair) ? oldest.tail : oldest.head;
      exp_update[cycle+1] = '{
          1'b1,
          u.pc,
          u.ftq_idx,
          oldest.rep_kind,
          oldest.taken,
          oldest.target,
          oldest.mispredict
      };
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Expected events of one cycle, from the operations in flight
  // ---------------------------------------------------------------------------------------
  task automatic check_outputs();
    logic              exp_valid [4];
    rob_id_t           exp_rob   [4];
    logic              exp_exc   [4];
    logic              agu_valid [2];
    exec_uop_t         agu_uop   [2];
    xlen_t             agu_rs1   [2];
    xlen_t             agu_rs2   [2];
    br_mask_t          agu_mask  [2];
    br_mask_t          rm;
    bit          [1:0] agu_parts;
    tb_exec_inst       csr_inst;
    tb_exec_inst       wake_inst;
    for (int p = 0; p < 4; p++) begin
      exp_valid[p] = 1'b0;
      exp_rob[p]   = '0;
      exp_exc[p]   = 1'b0;
    end
    for (int m = 0; m < 2; m++) agu_valid[m] = 1'b0;
    agu_parts = 2'b11;
    csr_inst  = null;
    wake_inst = null;
    foreach (inflight[f]) begin
      tb_exec_inst i;
      i = inflight[f];
      if (i.killed) continue;
      unique case (i.kind)
        IkAlu, IkBru: begin
          if (i.rr + 2 == cycle) begin
            exp_valid[i.port] = 1'b1;
            exp_rob[i.port]   = i.head.rob_id;
          end
        end
        IkPair: begin
          if (i.rr + 2 == cycle) begin
            exp_valid[i.port] = 1'b1;
            exp_rob[i.port]   = i.head.rob_id;
          end
          if (i.rr + 3 == cycle && i.tail.fu != FU_ST) begin
            exp_valid[i.port] = 1'b1;
            exp_rob[i.port]   = i.tail.rob_id;
          end
          if (i.rr + 2 == cycle && i.tail.fu == FU_ST) begin
            agu_valid[0] = 1'b1;
            agu_uop[0]   = i.tail;
            agu_rs1[0]   = i.tail_rs1;
            agu_rs2[0]   = i.tail_rs2;
            agu_mask[0]  = i.tail.br_mask;
          end
        end
        IkMul: begin
          if (i.rr + 4 == cycle) begin
            exp_valid[3] = 1'b1;
            exp_rob[3]   = i.head.rob_id;
          end
        end
        IkDiv: begin
          if (i.wake >= 0 && i.wake + 1 == cycle) begin
            exp_valid[3] = 1'b1;
            exp_rob[3]   = i.head.rob_id;
          end
          if (i.wake < 0) wake_inst = i;
        end
        IkCsr: begin
          if (i.rr + 1 == cycle) csr_inst = i;
          if (i.rr + 2 == cycle) begin
            exp_valid[3] = 1'b1;
            exp_rob[3]   = i.head.rob_id;
            exp_exc[3]   = i.csr_illegal;
          end
        end
        IkLoad, IkStore: begin
          if (i.rr == cycle) begin
            agu_valid[i.port-4] = 1'b1;
            agu_uop[i.port-4]   = i.head;
            agu_rs1[i.port-4]   = i.head_rs1;
            agu_rs2[i.port-4]   = i.head_rs2;
            agu_mask[i.port-4]  = i.head.br_mask;
            if (i.port == 4) agu_parts = i.st_parts;
          end
        end
        default: ;
      endcase
    end
    // Completions
    for (int p = 0; p < 4; p++) begin
      complete_t c;
      c = complete.port[p];
      if (c.valid !== exp_valid[p] || (exp_valid[p] && (c.rob_id !== exp_rob[p] ||
          c.exc_valid !== exp_exc[p] ||
          (exp_exc[p] && c.exc_cause !== EXC_ILLEGAL_INSTR)))) begin
        $display("ERROR cycle %0d: complete port %0d valid %b rob %0h exc %b, expected %b %0h %b",
                 cycle, p, c.valid, c.rob_id, c.exc_valid, exp_valid[p], exp_rob[p], exp_exc[p]);
        errors++;
      end
      if (c.valid) cnt_completed++;
    end
    // Memory operations to the LSU
    for (int m = 0; m < 2; m++) begin
      if (agu.valid[m] !== agu_valid[m] || (agu_valid[m] &&
          (agu.uop[m].rob_id !== agu_uop[m].rob_id || agu.uop[m].fu !== agu_uop[m].fu ||
           agu.rs1_data[m] !== agu_rs1[m] ||
           (agu_uop[m].fu == FU_ST && agu.rs2_data[m] !== agu_rs2[m])))) begin
        $display(
            "ERROR cycle %0d: agu slot %0d valid %b rob %0h rs1 %h rs2 %h, expected %b %0h %h %h",
            cycle, m, agu.valid[m], agu.uop[m].rob_id, agu.rs1_data[m], agu.rs2_data[m],
            agu_valid[m], agu_uop[m].rob_id, agu_rs1[m], agu_rs2[m]);
        errors++;
      end
    end
    // Masks to the LSU: current, except for this cycle's resolved bits, which the LSU clears.
    rm = exp_resolve_mask.exists(cycle) ? exp_resolve_mask[cycle] : '0;
    for (int m = 0; m < 2; m++) begin
      if (agu_valid[m] && ((agu.uop[m].br_mask & ~rm) !== agu_mask[m])) begin
        $display("ERROR cycle %0d: agu slot %0d mask %h, expected %h", cycle, m,
                 agu.uop[m].br_mask, agu_mask[m]);
        errors++;
      end
    end
    // Store parts on slot 0: as the scheduler named them for MEM0, both for a store tail
    if (agu_valid[0] && ({agu.st_data, agu.st_addr} !== agu_parts)) begin
      $display("ERROR cycle %0d: agu slot 0 store parts %b%b, expected %b", cycle, agu.st_data,
               agu.st_addr, agu_parts);
      errors++;
    end
    // CSR requests
    if (csr.valid !== (csr_inst != null) || (csr_inst != null &&
        (csr.op !== csr_inst.head.op || csr.addr !== csr_inst.head.imm[11:0] ||
         csr.wdata !== csr_inst.csr_wdata || csr.write !== csr_inst.csr_write ||
         csr.rob_id !== csr_inst.head.rob_id))) begin
      $display("ERROR cycle %0d: csr request valid %b addr %h wdata %h write %b", cycle, csr.valid,
               csr.addr, csr.wdata, csr.write);
      errors++;
    end
    // Tag broadcasts: the CSR in EX, or the divide in flight.
    if (csr_inst != null) begin
      if (wakeup.bus[0].valid !== csr_inst.head.rd_valid ||
          (csr_inst.head.rd_valid && wakeup.bus[0].tag !== csr_inst.head.rd_preg)) begin
        $display("ERROR cycle %0d: CSR wakeup valid %b tag %0d", cycle, wakeup.bus[0].valid,
                 wakeup.bus[0].tag);
        errors++;
      end
    end else if (wakeup.bus[0].valid) begin
      if (wake_inst == null || wakeup.bus[0].tag !== wake_inst.head.rd_preg) begin
        $display("ERROR cycle %0d: unexpected wakeup tag %0d", cycle, wakeup.bus[0].tag);
        errors++;
      end else begin
        wake_inst.wake = cycle;
        pready[wake_inst.head.rd_preg] = cycle + 2;
        checks.push_back('{wake_inst.head.rd_preg, wake_inst.head_value, cycle + 1, wake_inst});
        pchecks[wake_inst.head.rd_preg]++;
      end
    end
    if (wake_inst != null && wake_inst.wake < 0 && cycle - wake_inst.rr > DivTimeout) begin
      $display("ERROR cycle %0d: divide rob %0h never broadcast", cycle, wake_inst.head.rob_id);
      errors++;
      wake_inst.wake = cycle;
    end
  endtask

  task automatic check_branch_outputs();
    exp_kill_t   k;
    exp_update_t u;
    logic        fl;
    br_mask_t    km;
    br_mask_t    rm;
    km = exp_kill_mask.exists(cycle) ? exp_kill_mask[cycle] : '0;
    rm = exp_resolve_mask.exists(cycle) ? exp_resolve_mask[cycle] : '0;
    k  = exp_kill.exists(cycle) ? exp_kill[cycle] : '0;
    u  = exp_update.exists(cycle) ? exp_update[cycle] : '0;
    fl = flush_at.exists(cycle) && flush_at[cycle];
    if (flush.br_kill !== k.valid || (k.valid && (flush.br_rob_id !== k.rob_id ||
        flush.br_ckpt !== k.ckpt))) begin
      $display("ERROR cycle %0d: br_kill %b rob %0h ckpt %0d, expected %b %0h %0d", cycle,
               flush.br_kill, flush.br_rob_id, flush.br_ckpt, k.valid, k.rob_id, k.ckpt);
      errors++;
    end
    if (flush.kill_mask !== km || flush.resolve_mask !== rm) begin
      $display("ERROR cycle %0d: kill_mask %h resolve_mask %h, expected %h %h", cycle,
               flush.kill_mask, flush.resolve_mask, km, rm);
      errors++;
    end
    if (redirect.valid !== (k.valid && !fl) || (k.valid && !fl &&
        (redirect.pc !== k.next_pc || redirect.ftq_idx !== k.ftq_idx ||
         redirect.taken !== k.taken || redirect.kind !== k.kind))) begin
      $display("ERROR cycle %0d: redirect %b pc %h taken %b kind %0d, expected %b %h %b %0d",
               cycle, redirect.valid, redirect.pc, redirect.taken, redirect.kind, k.valid && !fl,
               k.next_pc, k.taken, k.kind);
      errors++;
    end
    if (bp_update.valid !== (u.valid && !fl) || (u.valid && !fl &&
        (bp_update.pc !== u.pc || bp_update.ftq_idx !== u.ftq_idx ||
         bp_update.kind !== u.kind || bp_update.taken !== u.taken ||
         bp_update.target !== u.target || bp_update.mispredict !== u.mispredict))) begin
      $display(
          "ERROR cycle %0d: bp_update %b pc %h taken %b target %h mp %b, expected %b %h %b %h %b",
          cycle, bp_update.valid, bp_update.pc, bp_update.taken, bp_update.target,
          bp_update.mispredict, u.valid && !fl, u.pc, u.taken, u.target, u.mispredict);
      errors++;
    end
    if (perf.inc[EV_BR_RESOLVED] !== 3'(exp_resolved.exists(
            cycle
        ) ? exp_resolved[cycle] : 0) || perf.inc[EV_BR_MISPREDICT] !== 3'(k.valid)) begin
      $display("ERROR cycle %0d: perf resolved %0d mispredict %0d", cycle,
               perf.inc[EV_BR_RESOLVED], perf.inc[EV_BR_MISPREDICT]);
      errors++;
    end
  endtask

  // Register values: through the SFENCE.VMA read port in a cycle without an MDU operation in
  // register read (the port then reads on the MDU's register-file ports), otherwise in the
  // register file's contents.
  task automatic check_trace();
    reg_check_t q[$];
    if (port_exp.exists(cycle)) begin
      q = port_exp[cycle];
      foreach (q[t]) begin
        if (sfence_rd.data[t] !== q[t].value) begin
          $display("ERROR cycle %0d: port %0d p%0d = %h, expected %h (written in %0d)", cycle, t,
                   q[t].preg, sfence_rd.data[t], q[t].value, q[t].written);
          errors++;
        end
        cnt_trace_checks++;
        cnt_port_checks++;
      end
      port_exp.delete(cycle);
    end
    if (!trace_exp.exists(cycle)) return;
    q = trace_exp[cycle];
    foreach (q[t]) begin
      xlen_t v;
      v = dut.i_prf.regs[q[t].preg];
      if (v !== q[t].value) begin
        $display("ERROR cycle %0d: p%0d = %h, expected %h (written in %0d)", cycle, q[t].preg, v,
                 q[t].value, q[t].written);
        errors++;
      end
      cnt_trace_checks++;
    end
    trace_exp.delete(cycle);
  endtask

  // Monitor: outputs of each cycle, sampled at its closing edge.
  always @(posedge clk) begin
    if (!rst) begin
      check_outputs();
      check_branch_outputs();
      check_trace();
      if (issue.port_block[5:4] !== agu.port_block) begin
        $display("ERROR cycle %0d: memory port_block not passed through", cycle);
        errors++;
      end
      if (issue.port_block[2:0] !== 3'b000) begin
        $display("ERROR cycle %0d: ALU or BRU port blocked", cycle);
        errors++;
      end
    end
    mdu_blocked_prev <= issue.port_block[3];
    div_busy_prev <= issue.div_busy;
    if (!rst && div_busy_prev && !issue.div_busy) div_free_at = cycle;
    if (!rst && issue.port_block[3]) cnt_div_wait++;
    mem_blocked_prev <= agu.port_block;
  end

  // ---------------------------------------------------------------------------------------
  // Driver: one call per cycle, at the falling edge
  // ---------------------------------------------------------------------------------------
  task automatic drive_idle();
    issue.valid     = '0;
    issue.uop       = '0;
    issue.is_pair   = '0;
    issue.tail      = '0;
    issue.st_addr   = 1'b1;
    issue.st_data   = 1'b1;
    ldwb.valid      = '0;
    ldwb.preg       = '0;
    ldwb.data       = '0;
    flush.flush_all = 1'b0;
    agu.port_block  = '0;
    for (int t = 0; t < 2; t++) sfence_rd.addr[t] = '0;
  endtask

  function automatic bit inst_done(tb_exec_inst i);
    if (i.killed) return 1;
    if (!i.issued) return 0;
    unique case (i.kind)
      IkAlu, IkBru, IkCsr: return cycle > i.rr + 2;
      IkPair: return cycle > i.rr + 3;
      IkMul: return cycle > i.rr + 4;
      IkDiv: return i.wake >= 0 && cycle > i.wake + 1;
      IkLoad: return cycle > i.rr + LoadLatency;
      default: return cycle > i.rr;
    endcase
  endfunction

  task automatic drive_cycle(bit allow_flush);
    tb_exec_inst picked[6];
    exp_kill_t   k;
    bit          fl;
    int          t;
    bit          port;
    drive_idle();
    // The scheduler selected these in the previous cycle, before seeing this cycle's kill.
    // Their masks have the previous cycle's resolves applied, or now and then not (a grant
    // register that does not apply the broadcast).
    pick_ops(picked);
    stale_sched = ($urandom_range(3) == 0);
    for (int p = 0; p < 6; p++) begin
      if (picked[p] == null) continue;
      issue.valid[p] = 1'b1;
      issue.uop[p]   = picked[p].head;
      if (stale_sched) begin
        issue.uop[p].br_mask = picked[p].head_mask_prev;
        if (picked[p].head_mask_prev != picked[p].head.br_mask) cnt_stale_mask++;
      end
      picked[p].st_parts = 2'b11;
      if (p == 4 && picked[p].kind == IkStore) begin
        // A store's address part, data part or both, as the scheduler issues them
        picked[p].st_parts = 2'($urandom_range(1, 3));
        issue.st_addr = picked[p].st_parts[0];
        issue.st_data = picked[p].st_parts[1];
      end
      if (picked[p].kind == IkPair) begin
        issue.is_pair[p] = 1'b1;
        issue.tail[p]    = picked[p].tail;
        if (stale_sched) issue.tail[p].br_mask = picked[p].tail_mask_prev;
      end
    end
    // Kills of this cycle.
    fl = allow_flush && ($urandom_range(399) == 0);
    flush_at[cycle] = fl;
    flush.flush_all = fl;
    k = exp_kill.exists(cycle) ? exp_kill[cycle] : '0;
    if (k.valid) count_kill_scenarios(k);
    if (fl) begin
      cnt_flushes++;
      apply_kill(1'b1, k);
      ckpts.flush(cycle);
      rob.delete();
      csr_pending = 1'b0;
    end else if (k.valid) begin
      apply_kill(1'b0, k);
    end
    apply_broadcast();
    resolve_cycle();
    // LSU model: load write-back four cycles after RR.
    foreach (inflight[f]) begin
      tb_exec_inst i;
      i = inflight[f];
      if (i.kind == IkLoad && !i.killed && i.rr + LoadLatency == cycle) begin
        ldwb.valid[i.port-4] = 1'b1;
        ldwb.preg[i.port-4]  = i.head.rd_preg;
        ldwb.data[i.port-4]  = i.head_value;
      end
    end
    // The LSU sometimes takes a memory pipe.
    agu.port_block[0] = ($urandom_range(19) == 0);
    agu.port_block[1] = ($urandom_range(19) == 0);
    // Register values, one cycle or more after their write: through the SFENCE.VMA read port
    // when no MDU operation is in register read, else up to CommitWidth from the contents.
    t = 0;
    port = !issue.valid[3];
    for (int c = 0; c < checks.size() && t < (port ? 2 : CommitWidth);) begin
      if (checks[c].inst.killed) begin
        pchecks[checks[c].preg]--;
        checks.delete(c);
      end else if (checks[c].written < cycle) begin
        if (port) begin
          sfence_rd.addr[t] = checks[c].preg;
          port_exp[cycle].push_back(checks[c]);
        end else begin
          trace_exp[cycle].push_back(checks[c]);
        end
        pchecks[checks[c].preg]--;
        checks.delete(c);
        t++;
      end else begin
        c++;
      end
    end
    // Retire, drop finished operations, free registers.
    while (rob.size() > 0 && inst_done(
        rob[0]
    )) begin
      if (rob[0].kind == IkCsr && !rob[0].killed) csr_pending = 1'b0;
      void'(rob.pop_front());
    end
    for (int f = inflight.size() - 1; f >= 0; f--) begin
      if (inst_done(inflight[f]) && cycle > inflight[f].rr + 4) inflight.delete(f);
    end
    for (int p = 0; p < PhysRegs; p++) begin
      if (pstate[p] == 2 && preaders[p] == 0 && pchecks[p] == 0 && plast_read[p] < cycle) begin
        pstate[p] = 0;
      end
    end
    for (int n = 0; n < 4 && live_regs.size() > LiveTarget; n++) begin
      int p;
      p = live_regs[n];
      if (preaders[p] == 0 && pchecks[p] == 0 && plast_read[p] < cycle && pready[p] < cycle) begin
        pstate[p] = 0;
        live_regs.delete(n);
      end
    end
    // Dispatch new instructions into the window.
    rob_count = 0;
    foreach (rob[r]) rob_count += (rob[r].kind == IkPair) ? 2 : 1;
    // Now and then a CSR access: dispatch stops until the machine is empty, then the CSR is
    // dispatched alone.
    if (generating && !csr_wanted && !csr_pending && $urandom_range(999) == 0) csr_wanted = 1'b1;
    if (csr_wanted && rob.size() == 0 && window.size() == 0 && inflight.size() == 0) begin
      tb_exec_inst i;
      i = gen_inst(1'b1);
      window.push_back(i);
      rob.push_back(i);
      csr_wanted = 1'b0;
    end
    for (
        int n = 0;
        n < 4 && generating && !csr_pending && !csr_wanted && window.size() < Window &&
         rob_count + 2 < RobEntries;
        n++
    ) begin
      tb_exec_inst i;
      int free_count;
      free_count = 0;
      for (int p = 0; p < PhysRegs; p++) free_count += (pstate[p] == 0);
      if (free_count < 3) break;
      i = gen_inst(1'b0);
      window.push_back(i);
      rob.push_back(i);
      rob_count += (i.kind == IkPair) ? 2 : 1;
    end
  endtask

  // Reset in the middle of traffic: everything in flight is lost, nothing completes after the
  // reset, and the register file keeps its contents (it has no reset).
  task automatic reset_under_traffic();
    exp_kill_t none;
    none = '0;
    rst  = 1'b1;
    drive_idle();
    apply_kill(1'b1, none);
    ckpts.flush(cycle);
    rob.delete();
    csr_pending = 1'b0;
    csr_wanted  = 1'b0;
    for (int c = 0; c < 2; c++) begin
      flush_at[cycle]           = 1'b1;
      exp_kill[cycle+1]         = '0;
      exp_update[cycle+1]       = '0;
      exp_resolved[cycle+1]     = 0;
      exp_kill_mask[cycle+1]    = '0;
      exp_resolve_mask[cycle+1] = '0;
      @(negedge clk);
      drive_idle();
    end
    rst = 1'b0;
    cnt_resets++;
    drive_cycle(1'b0);
  endtask

  // A dependence chain of single-cycle adds, issued at the earliest cycle the wakeup contract
  // allows: one add every other cycle as single operations, one add per cycle as pairs.
  // Returns completions per cycle from the first issue to the last completion.
  task automatic measure_chain(int mode, int ops, output real ipc);
    longint first;
    int     done0;
    int     want;
    chain_mode = mode;
    done0      = cnt_completed;
    first      = -1;
    want       = 0;
    generating = 1'b1;
    while (cnt_completed - done0 < ops) begin
      @(negedge clk);
      if (want >= ops) generating = 1'b0;
      drive_cycle(1'b0);
      if (first < 0 && cnt_issued > 0 && inflight.size() > 0) first = cycle;
      want = cnt_issued * ((mode == 2) ? 2 : 1);
      if (cycle > Watchdog) break;
    end
    ipc = real'(ops) / real'(cycle - first);
    generating = 1'b0;
    chain_mode = 0;
    while (inflight.size() > 0 || checks.size() > 0) begin
      @(negedge clk);
      drive_cycle(1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint      end_cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    debug       = $test$plusargs("debug");
    cycle       = 0;
    errors      = 0;
    next_rob    = '0;
    next_pc     = 64'h8000_0000;
    csr_pending = 1'b0;
    csr_wanted  = 1'b0;
    generating  = 1'b0;
    chain_mode  = 0;
    lane_busy   = '{-1, -1, -1};
    ckpts       = new();
    for (int p = 0; p < PhysRegs; p++) begin
      pstate[p]     = 0;
      preaders[p]   = 0;
      pchecks[p]    = 0;
      plast_read[p] = -1;
      pready[p]     = 0;
      pkind[p]      = PkInit;
    end
    rst = 1'b1;
    drive_idle();
    repeat (3) @(negedge clk);
    rst = 1'b0;
    // Initial register values through the load write-back ports, two per cycle.
    for (int p = 0; p < InitRegs; p += 2) begin
      @(negedge clk);
      drive_idle();
      for (int l = 0; l < 2; l++) begin
        pval[p+l]   = pick_operand();
        pready[p+l] = cycle + 1;
        pstate[p+l] = 1;
        live_regs.push_back(p + l);
        ldwb.valid[l] = 1'b1;
        ldwb.preg[l]  = preg_t'(p + l);
        ldwb.data[l]  = pval[p+l];
      end
    end
    // Dependence-chain throughput, single operations and pairs.
    begin
      int issued0;
      issued0 = cnt_issued;
      measure_chain(1, ChainOps, chain_ipc_single);
      cnt_issued = issued0;
      measure_chain(2, ChainOps, chain_ipc_pair);
      cnt_issued = issued0;
    end
    generating = 1'b1;
    end_cycle  = cycle + NumCycles;
    while (cycle < end_cycle) begin
      @(negedge clk);
      if ((end_cycle - cycle) % (NumCycles / 3) == 0) reset_under_traffic();
      else drive_cycle(1'b1);
    end
    // Drain: no new instructions; everything in flight finishes.
    generating = 1'b0;
    while ((window.size() > 0 || inflight.size() > 0 || checks.size() > 0) &&
           cycle < end_cycle + 500) begin
      @(negedge clk);
      drive_cycle(1'b0);
    end
    @(negedge clk);
    drive_idle();
    repeat (2) @(negedge clk);
    if (window.size() > 0 || inflight.size() > 0) begin
      $display("ERROR: %0d operations left after the drain", window.size() + inflight.size());
      foreach (window[w]) begin
        $display("  window %s rob %0h gen %0d rs1 %0d(%b) ready %0d rs2 %0d(%b) ready %0d",
                 window[w].kind.name(), window[w].head.rob_id, window[w].gen_cycle,
                 window[w].head.rs1_preg, window[w].head.rs1_valid,
                 pready[window[w].head.rs1_preg], window[w].head.rs2_preg,
                 window[w].head.rs2_valid, pready[window[w].head.rs2_preg]);
      end
      foreach (inflight[f]) begin
        $display("  inflight %s rob %0h rr %0d wake %0d killed %b", inflight[f].kind.name(),
                 inflight[f].head.rob_id, inflight[f].rr, inflight[f].wake, inflight[f].killed);
      end
      errors++;
    end
    $display("exec: %0d issued, %0d completions, %0d register checks (%0d on the SFENCE port)",
             cnt_issued, cnt_completed, cnt_trace_checks, cnt_port_checks);
    $display("exec: pairs alu/branch/store %0d/%0d/%0d, bypass rr %0d ex %0d tail-fwd %0d mul %0d",
             cnt_pairs[0], cnt_pairs[1], cnt_pairs[2], cnt_rr_bypass, cnt_ex_bypass, cnt_tail_fwd,
             cnt_mul_bypass);
    $display("exec: mispredicts %0d (tails %0d), multi-resolve %0d, RR kills %0d, flushes %0d",
             cnt_mispredicts, cnt_tail_mispredicts, cnt_multi_resolve, cnt_kills_rr, cnt_flushes);
    $display("exec: divides %0d, CSR %0d, resets %0d, ALU operations on BRU %0d, pairs %0d",
             cnt_divs, cnt_csrs, cnt_resets, cnt_bru_alu, cnt_bru_pair);
    $display("exec: multiplies during a divide %0d, divide results held %0d cycles, %0s %0d",
             cnt_mul_in_div, cnt_div_wait, "divides right after the divider freed", cnt_div_next);
    $display("exec: dependent add chain %.2f per cycle as single operations, %.2f as pairs",
             chain_ipc_single, chain_ipc_pair);
    $display("exec: masks: kill+resolve %0d, resolve dropped %0d, resolve in mul %0d div %0d",
             cnt_kill_with_resolve, cnt_resolve_dropped, cnt_resolve_mul, cnt_resolve_div);
    $display("exec: masks: waiting branch tail killed %0d, divide killed %0d spared %0d",
             cnt_ws_branch_kill, cnt_kill_div_dead, cnt_kill_div_live);
    $display("exec: masks: reused-checkpoint kills %0d, stale masks %0d, JAL without one %0d",
             cnt_reuse_kill, cnt_stale_mask, cnt_no_ckpt);
    if (errors == 0 && cnt_pairs[0] > 0 && cnt_pairs[1] > 0 && cnt_pairs[2] > 0 &&
        cnt_rr_bypass > 0 && cnt_ex_bypass > 0 && cnt_tail_fwd > 0 && cnt_mul_bypass > 0 &&
        cnt_tail_mispredicts > 0 && cnt_multi_resolve > 0 && cnt_kills_rr > 0 &&
        cnt_flushes > 0 && cnt_divs > 0 && cnt_csrs > 0 && cnt_resets > 0 && cnt_bru_alu > 0 &&
        cnt_bru_pair > 0 &&
        cnt_mul_in_div > 0 && cnt_div_wait > 0 && cnt_div_next > 0 &&
        cnt_kill_with_resolve > 0 && cnt_resolve_dropped > 0 && cnt_resolve_mul > 0 &&
        cnt_resolve_div > 0 && cnt_ws_branch_kill > 0 && cnt_kill_div_dead > 0 &&
        cnt_kill_div_live > 0 && cnt_reuse_kill > 0 && cnt_stale_mask > 0 && cnt_no_ckpt > 0 &&
        chain_ipc_pair >= 0.9 && chain_ipc_single >= 0.45 && cnt_trace_checks > 1000 &&
        cnt_port_checks > 100) begin
      $display("PASS exec: %0d operations, %0d register checks, add chain %.2f/%.2f, seed %0d",
               cnt_issued, cnt_trace_checks, chain_ipc_single, chain_ipc_pair, seed);
    end else begin
      $display("FAIL exec: %0d errors, seed %0d (or a scenario not reached)", errors, seed);
      $fatal(1);
    end
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("FAIL exec: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

endmodule
