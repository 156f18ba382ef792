// Random loop program and the fetch walk over it. The program is a straight run of
// instructions with dependence chains over a small register pool, forward conditional
// branches and jumps, and a closing JAL back to the start. The walk delivers fetch groups
// along the predicted path: a branch follows its predicted direction (which changes now and
// then), a JAL is usually predicted taken to its target.
class tb_prog;

  typedef struct {
    xlen_t     pc;
    bit [31:0] bits;
    bit        rvc;
    bit        is_branch;
    bit        is_jal;
    int        target;     // instruction index of a branch or jump target
    bit        dir;        // predicted direction of a branch
  } inst_t;

  inst_t insts                                           [$];
  xlen_t base;
  int    idx;  // next instruction of the walk
  int    reg_pool;  // registers x1..x<reg_pool> are used

  static function bit [31:0] r_type(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] i_type(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                    bit [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function bit [4:0] rnd_reg();
    return 5'($urandom_range(reg_pool, 1));
  endfunction

  // One random instruction at index i of a program of n; the last one closes the loop.
  function inst_t rnd_inst(int i, int n);
    inst_t e;
    int    r;
    e = '{default: 0};
    r = $urandom_range(99);
    if (i == n - 1) begin
      e.is_jal = 1;
      e.target = 0;
    end else if (r < 30) begin  // register-register ALU
      bit [2:0] f3;
      f3 = 3'($urandom_range(7));
      e.bits = r_type((f3 == 0 && $urandom_range(1)) ? 7'h20 : 7'h00, rnd_reg(), rnd_reg(), f3,
                      rnd_reg(), 7'h33);
    end else if (r < 48) begin  // ALU immediate
      e.bits = i_type(12'($urandom_range(40)), rnd_reg(), 3'b000, rnd_reg(), 7'h13);
    end else if (r < 62) begin  // compressed ALU: c.add, c.addi, c.mv, c.li
      bit [4:0] rd;
      rd = rnd_reg();
      e.rvc = 1;
      case ($urandom_range(
          3
      ))
        0: e.bits = {16'b0, 3'b100, 1'b1, rd, rnd_reg(), 2'b10};
        1: e.bits = {16'b0, 3'b000, 1'b0, rd, 5'($urandom_range(31, 1)), 2'b01};
        2: e.bits = {16'b0, 3'b100, 1'b0, rd, rnd_reg(), 2'b10};
        default: e.bits = {16'b0, 3'b010, 1'b0, rd, 5'($urandom_range(31)), 2'b01};
      endcase
    end else if (r < 70) begin  // load
      e.bits = i_type(12'h8, rnd_reg(), 3'b011, rnd_reg(), 7'h03);
    end else if (r < 74) begin  // multiply
      e.bits = r_type(7'h01, rnd_reg(), rnd_reg(), 3'b000, rnd_reg(), 7'h33);
    end else if (r < 76) begin  // divide
      e.bits = r_type(7'h01, rnd_reg(), rnd_reg(), 3'b100, rnd_reg(), 7'h33);
    end else if (r < 84) begin  // store
      e.bits = {7'h0, rnd_reg(), rnd_reg(), 3'b011, 5'h8, 7'h23};
    end else if (r < 92) begin  // forward conditional branch
      e.is_branch = 1;
      e.target    = i + $urandom_range(3, 2);
      e.dir       = $urandom_range(1);
    end else if (r < 94) begin  // forward jump
      e.is_jal = 1;
      e.target = i + $urandom_range(3, 2);
    end else if (r < 95) begin  // CSR access (serialising)
      e.bits = {12'h340, rnd_reg(), 3'b001, rnd_reg(), 7'h73};
    end else if (r < 96) begin  // AUIPC or LUI
      e.bits = {20'($urandom()), rnd_reg(), $urandom_range(1) ? 7'h37 : 7'h17};
    end else if (r < 97) begin  // indirect jump, predicted taken to the next instruction
      e.bits   = i_type(12'h0, rnd_reg(), 3'b000, 5'd0, 7'h67);
      e.is_jal = 0;
    end else begin  // shift immediate
      e.bits = i_type({6'h0, 6'($urandom_range(63))}, rnd_reg(), 3'b001, rnd_reg(), 7'h13);
    end
    if ((e.is_branch || e.is_jal) && e.target >= n) begin
      e.target = n - 1;
    end
    return e;
  endfunction

  // Builds a program of n instructions at base b.
  function void build(xlen_t b, int n, int pool);
    base     = b;
    reg_pool = pool;
    insts.delete();
    for (int i = 0; i < n; i++) begin
      insts.push_back(rnd_inst(i, n));
    end
    place();
    idx = 0;
  endfunction

  // Changes k non-control instructions at the same addresses: a new instruction of the same
  // size, the same instruction with another destination register, or a forward branch; or
  // replaces a forward jump by an ALU instruction.
  function void mutate(int k);
    if (insts.size() < 3) return;
    for (int j = 0; j < k; j++) begin
      int    i;
      inst_t e;
      i = $urandom_range(insts.size() - 2);
      if (insts[i].is_jal && $urandom_range(1)) begin
        // A jump disappears under pointers trained across it.
        insts[i].is_jal = 0;
        insts[i].bits   = i_type(12'($urandom_range(40)), rnd_reg(), 3'b000, rnd_reg(), 7'h13);
        continue;
      end
      if (insts[i].is_branch || insts[i].is_jal) continue;
      if ($urandom_range(1)) begin
        insts[i].bits[11:7] = rnd_reg();
        continue;
      end
      if (!insts[i].rvc && $urandom_range(4) == 0) begin
        // A branch appears where the table may hold a pointer across it.
        insts[i].is_branch = 1;
        insts[i].target    = (i + 2 < insts.size()) ? i + 2 : insts.size() - 1;
        insts[i].dir       = $urandom_range(1);
        place();
        continue;
      end
      do begin
        e = rnd_inst(i, insts.size());
      end while (e.rvc != insts[i].rvc || e.is_branch || e.is_jal);
      insts[i].bits = e.bits;
    end
  endfunction

  // Directed program for the control bit: a head, a jump over one instruction, and a consumer
  // of the head both right after the jump and at its target, so that a pointer trained with the
  // jump taken is checked against a path without it (toggle_jump) and the other way round.
  function void build_path_case(xlen_t b);
    base = b;
    reg_pool = 6;
    insts.delete();
    for (int i = 0; i < 8; i++) insts.push_back('{default: 0});
    insts[0].bits   = i_type(12'd5, 5'd0, 3'b000, 5'd1, 7'h13);  // addi x1, x0, 5
    insts[1].is_jal = 1;  // jal x0, +8
    insts[1].target = 3;
    insts[2].bits   = r_type(7'h00, 5'd5, 5'd1, 3'b000, 5'd4, 7'h33);  // add x4, x1, x5
    insts[3].bits   = r_type(7'h00, 5'd3, 5'd1, 3'b000, 5'd2, 7'h33);  // add x2, x1, x3
    insts[4].bits   = i_type(12'd1, 5'd2, 3'b000, 5'd6, 7'h13);  // addi x6, x2, 1
    insts[5].bits   = i_type(12'd2, 5'd6, 3'b000, 5'd7, 7'h13);  // addi x7, x6, 2
    insts[6].bits   = i_type(12'd3, 5'd7, 3'b000, 5'd3, 7'h13);  // addi x3, x7, 3
    insts[7].is_jal = 1;  // back to the start
    insts[7].target = 0;
    place();
    idx = 0;
  endfunction

  // Directed program: a loop of `chains` interleaved chains of n dependent adds each
  // (add xc, xc, x8 for chain c = 1..chains), every one a candidate head and tail, closed by a
  // jump. The tail of each head lies `chains` instructions after it.
  function void build_chain(xlen_t b, int chains, int n);
    base = b;
    reg_pool = chains;
    insts.delete();
    for (int i = 0; i < n * chains; i++) begin
      bit [4:0] c;
      c = 5'(i % chains + 1);
      insts.push_back('{default: 0});
      insts[i].bits = r_type(7'h00, 5'd8, c, 3'b000, c, 7'h33);
    end
    insts.push_back('{default: 0});
    insts[n*chains].is_jal = 1;
    insts[n*chains].target = 0;
    place();
    idx = 0;
  endfunction

  // Stale pointers between pairs: replaces instruction i of the program (not its closing
  // jump) by one that no pair may span or that breaks the pairs trained across it: a CSR
  // access (serialising), an illegal word (exception), a write of a register the chains read
  // (x8, or another chain's register), a conditional branch to the next instruction, or a jump
  // to the next instruction. Returns the replaced instruction for restore_inst.
  function inst_t stale_inst(int i);
    inst_t old;
    inst_t e;
    old = insts[i];
    e   = '{default: 0};
    case ($urandom_range(
        5
    ))
      0: e.bits = {12'h340, 5'd8, 3'b010, 5'd0, 7'h73};  // csrrs x0, mscratch, x8
      1: e.bits = 32'h0000_0000;  // illegal
      2: e.bits = i_type(12'd3, 5'd0, 3'b000, 5'd8, 7'h13);  // addi x8, x0, 3
      3: e.bits = i_type(12'd1, 5'd0, 3'b000, 5'($urandom_range(reg_pool, 1)), 7'h13);
      4: begin
        e.is_branch = 1;
        e.target    = i + 1;
        e.dir       = $urandom_range(1);
      end
      default: begin
        e.is_jal = 1;
        e.target = i + 1;
      end
    endcase
    insts[i] = e;
    place();
    return old;
  endfunction

  function void restore_inst(int i, inst_t old);
    insts[i] = old;
    place();
  endfunction

  // Turns the directed program's jump into an ALU instruction, or back.
  function void toggle_jump();
    insts[1].is_jal = !insts[1].is_jal;
    if (!insts[1].is_jal) insts[1].bits = i_type(12'd1, 5'd0, 3'b000, 5'd6, 7'h13);
    place();
  endfunction

  // Addresses, then the control-transfer encodings.
  function void place();
    xlen_t pc;
    pc = base;
    foreach (insts[i]) begin
      insts[i].pc = pc;
      pc += insts[i].rvc ? 2 : 4;
    end
    foreach (insts[i]) begin
      if (insts[i].is_branch || insts[i].is_jal) begin
        bit [20:0] off;
        off = 21'(insts[insts[i].target].pc - insts[i].pc);
        if (insts[i].is_branch) begin
          insts[i].bits = {
            off[12],
            off[10:5],
            rnd_reg(),
            rnd_reg(),
            $urandom_range(1) ? 3'b000 : 3'b001,
            off[4:1],
            off[11],
            7'h63
          };
        end else begin
          insts[i].bits = {off[20], off[10:1], off[11], off[19:12], 5'd0, 7'h6f};
        end
      end
    end
  endfunction

  function int index_of(xlen_t pc);
    foreach (insts[i]) begin
      if (insts[i].pc == pc) return i;
    end
    return 0;
  endfunction

  // Next fetch group along the predicted path. `misjal` makes a JAL unpredicted now and then,
  // `flip` changes branch directions now and then.
  function void next_group(output logic [FetchWidth-1:0] valid,
                           output fetch_slot_t [FetchWidth-1:0] slot, input int max_n);
    int n;
    valid = '0;
    slot  = '0;
    n     = 0;
    while (n < max_n) begin
      inst_t e;
      bit    taken;
      e               = insts[idx];
      slot[n].pc      = e.pc;
      slot[n].instr   = e.bits;
      slot[n].is_rvc  = e.rvc;
      slot[n].ftq_idx = ftq_idx_t'(idx);
      taken           = 0;
      if (e.is_branch) begin
        if ($urandom_range(19) == 0) insts[idx].dir = !insts[idx].dir;
        taken = insts[idx].dir;
      end else if (e.is_jal) begin
        taken = ($urandom_range(9) != 0);
      end
      slot[n].pred_taken = taken;
      slot[n].pred_target = insts[e.target].pc;
      valid[n] = 1'b1;
      n++;
      // A group usually ends at a predicted-taken transfer; sometimes fetch continues it at
      // the target (the target's instructions were already in the fetch buffer).
      if (taken) begin
        idx = e.target;
        if ($urandom_range(1)) break;
        continue;
      end
      idx = (idx + 1 < insts.size()) ? idx + 1 : 0;
    end
  endfunction

endclass
