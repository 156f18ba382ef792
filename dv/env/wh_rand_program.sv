// Random instruction-stream generator: writes a machine-mode program straight into a memory,
// drawn with $urandom from a fixed seed (one call per field, through roll() and rnd32(); no
// randomize()). The stream mixes ALU, shift, W and M operations with dependence chains (a
// consumer of the previous result half of the time, which makes pair candidates), forward
// bounded branches and jumps,
// loads and stores of every size in a 256-byte region that aliases, AMOs, CSR accesses to
// scratch registers and counters, traps (ecall, ebreak, illegal, misaligned) served by a
// handler that skips the trapping instruction, and compressed instructions (RVC arithmetic,
// moves, shifts and forward c.beqz/c.bnez/c.j over one compressed op), after which 4-byte
// instructions sit at 2-byte boundaries. x29/x30 belong to the handler, x31 holds the
// data base. The program ends with a store of 1 to tohost. With +random_mem_order=<pct>,
// each draw of the stream is, with that percentage, a load/store burst to a few overlapping
// addresses instead (wh_rand_mem_seq: store-to-load forwarding, partial overlaps, ordering
// violations); the default 0 leaves the stream as without it.
class wh_rand_program;

  localparam bit [63:0] CodeBase = 64'h8000_0000;
  localparam bit [63:0] HandlerAddr = 64'h8000_F000;
  localparam bit [63:0] TohostAddr = 64'h8001_0000;
  localparam bit [63:0] DataBase = 64'h8002_0000;
  localparam int unsigned DataBytes = 256;
  localparam bit [4:0] RegData = 5'd31;

  wh_sparse_mem mem;
  bit [63:0] pc;
  int unsigned n_instr = 2000;
  protected bit [4:0] last_rd = 5'd1;
  int unsigned mem_order_pct = 0;
  // Registers the stream may write: x1..x<n_regs> (the rest belong to handlers and bases).
  int unsigned n_regs = 28;
  // Address the code at `pc` runs at, minus pc (the code's virtual address under
  // translation): PC-relative sequences use it.
  bit [63:0] va_delta = '0;

  function new(wh_sparse_mem mem);
    this.mem = mem;
  endfunction

  // Every draw goes through these functions: Verilator 5 evaluates equal expressions over
  // $urandom in one block (an unrolled loop included) once, so that `$urandom % 2` written
  // twice gives the same value twice; function calls are evaluated each time.
  static function int unsigned roll(int unsigned n);
    return $urandom % n;
  endfunction

  static function bit [31:0] rnd32();
    return $urandom;
  endfunction

  function void emit(bit [31:0] ins);
    mem.write(pc, 4, 64'(ins));
    pc += 4;
  endfunction

  function void emit16(bit [15:0] ins);
    mem.write(pc, 2, 64'(ins));
    pc += 2;
  endfunction

  // A nonzero 6-bit immediate or shift amount.
  static function bit [5:0] nonzero6();
    return 6'(1 + roll(63));
  endfunction

  // Register x8..x15 of the 3-bit fields, as the field value.
  static function bit [2:0] creg();
    return 3'(rnd32());
  endfunction

  // One compressed instruction of the quadrants 1 and 2 (no loads or stores: the data base
  // register is not one of x8..x15).
  protected function void emit_rvc();
    bit [4:0] rd = pick_rd();
    bit [4:0] rs2 = pick_src();
    bit [5:0] imm = 6'(rnd32());
    bit [5:0] nz = nonzero6();
    bit [2:0] rdc = creg();
    bit [2:0] rs2c = creg();
    int unsigned kind = roll(10);
    int unsigned br_kind = roll(3);
    if (rs2 == 0) rs2 = 5'd1;
    unique case (kind)
      0: emit16({3'b000, nz[5], rd, nz[4:0], 2'b01});  // c.addi
      1: emit16({3'b001, imm[5], rd, imm[4:0], 2'b01});  // c.addiw
      2: emit16({3'b010, imm[5], rd, imm[4:0], 2'b01});  // c.li
      3: begin  // c.lui (rd not x2)
        if (rd == 5'd2) rd = 5'd3;
        emit16({3'b011, nz[5], rd, nz[4:0], 2'b01});
      end
      4: emit16({3'b100, nz[5], 2'(roll(3)), rdc, nz[4:0], 2'b01});  // c.srli/srai/andi
      5: begin  // c.sub, c.xor, c.or, c.and, c.subw, c.addw
        bit w = (roll(3) == 0);
        emit16({3'b100, w, 2'b11, rdc, w ? 2'(roll(2)) : 2'(rnd32()), rs2c, 2'b01});
      end
      6: emit16({3'b000, nz[5], rd, nz[4:0], 2'b10});  // c.slli
      7: emit16({3'b100, 1'b0, rd, rs2, 2'b10});  // c.mv
      8: emit16({3'b100, 1'b1, rd, rs2, 2'b10});  // c.add
      default: begin  // c.beqz / c.bnez / c.j over one c.addi
        unique case (br_kind)
          0: emit16({3'b110, 3'b000, rdc, 5'b00100, 2'b01});  // c.beqz +4
          1: emit16({3'b111, 3'b000, rdc, 5'b00100, 2'b01});  // c.bnez +4
          default: emit16({3'b101, 11'b000_0000_0100, 2'b01});  // c.j +4
        endcase
        emit16({3'b000, 1'b0, rd, 5'd1, 2'b01});
      end
    endcase
    last_rd = (kind inside {4, 5}) ? {2'b01, rdc} : rd;
  endfunction

  static function bit [31:0] r_type(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] i_type(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                    bit [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] s_type(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], 7'b0100011};
  endfunction

  static function bit [31:0] b_type(bit [12:0] off, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {off[12], off[10:5], rs2, rs1, f3, off[4:1], off[11], 7'b1100011};
  endfunction

  // rd = target, PC-relative (auipc + addi).
  function void emit_la(bit [4:0] rd, bit [63:0] target);
    bit [63:0] delta = target - (pc + va_delta);
    bit [63:0] hi = (delta + 64'h800) >> 12;
    bit [63:0] lo = delta - (hi << 12);
    emit({hi[19:0], rd, 7'b0010111});
    emit(i_type(lo[11:0], rd, 3'b000, rd, 7'b0010011));
  endfunction

  static function bit [31:0] csr_op(bit [11:0] csr, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd);
    return i_type(csr, rs1, f3, rd, 7'b1110011);
  endfunction

  // rd = a 32-bit value, sign-extended (lui + addiw).
  function void emit_li(bit [4:0] rd, bit [31:0] value);
    bit [31:0] hi = (value + 32'h800) >> 12;
    bit [31:0] lo = value - (hi << 12);
    emit({hi[19:0], rd, 7'b0110111});
    emit(i_type(lo[11:0], rd, 3'b000, rd, 7'b0011011));
  endfunction

  protected function bit [4:0] pick_rd();
    bit [4:0] rd = 5'(1 + roll(n_regs));
    return rd;
  endfunction

  protected function bit [4:0] pick_src();
    if (roll(2) == 0) return last_rd;
    return 5'(roll(n_regs + 1));
  endfunction

  protected function void emit_alu();
    bit [4:0] rd = pick_rd();
    bit [4:0] rs1 = pick_src();
    bit [4:0] rs2 = 5'(roll(n_regs + 1));
    bit [2:0] f3 = 3'(rnd32());
    int unsigned kind = roll(6);
    unique case (kind)
      0: begin  // OP
        bit alt = (f3 == 3'b000 || f3 == 3'b101) && (roll(2) == 1);
        emit(r_type({1'b0, alt, 5'b0}, rs2, rs1, f3, rd, 7'b0110011));
      end
      1: begin  // OP-IMM
        bit [11:0] imm = 12'(rnd32());
        if (f3 == 3'b001) imm = {6'b0, imm[5:0]};
        if (f3 == 3'b101) imm = {1'b0, imm[10], 4'b0, imm[5:0]};
        emit(i_type(imm, rs1, f3, rd, 7'b0010011));
      end
      2: begin  // OP-32
        bit [2:0] w3 = (f3[0]) ? 3'b001 : (f3[1] ? 3'b101 : 3'b000);
        bit alt = (w3 != 3'b001) && (roll(2) == 1);
        emit(r_type({1'b0, alt, 5'b0}, rs2, rs1, w3, rd, 7'b0111011));
      end
      3: begin  // OP-IMM-32
        bit [ 2:0] w3 = (f3[0]) ? 3'b001 : (f3[1] ? 3'b101 : 3'b000);
        bit [11:0] imm = 12'(rnd32());
        if (w3 == 3'b001) imm = {7'b0, imm[4:0]};
        if (w3 == 3'b101) imm = {1'b0, imm[10], 5'b0, imm[4:0]};
        emit(i_type(imm, rs1, w3, rd, 7'b0011011));
      end
      4: begin  // M extension, sometimes W
        bit word = (roll(3) == 0);
        bit [2:0] m3 = word ? ((f3 == 3'b000) ? 3'b000 : {1'b1, f3[1:0]}) : f3;
        emit(r_type(7'b0000001, rs2, rs1, m3, rd, word ? 7'b0111011 : 7'b0110011));
      end
      default: begin  // LUI / AUIPC
        emit({20'(rnd32()), rd, ((roll(2)) != 0) ? 7'b0110111 : 7'b0010111});
      end
    endcase
    last_rd = rd;
  endfunction

  protected function void emit_mem();
    int unsigned pick;
    bit [4:0] rd = pick_rd();
    bit [2:0] size = 3'(roll(4));
    // Aligned most of the time; misaligned accesses trap and are skipped by the handler.
    bit [11:0] off = 12'((roll(DataBytes / 8)) * 8);
    if (roll(8) != 0) off = off & ~12'((1 << size) - 1);
    else off = off | 12'(roll(8));
    pick = roll(5);
    unique case (pick)
      0, 1:
      emit(i_type(off, RegData, ((roll(2)) != 0 && size != 3) ? size | 3'b100 : size, rd, 7'b0000011
           ));
      2, 3: emit(s_type(off, pick_src(), RegData, size));
      default: begin  // AMO on an aligned word or doubleword at the data base
        bit [4:0] funct5[9] = '{
            5'b00001,
            5'b00000,
            5'b00100,
            5'b01100,
            5'b01000,
            5'b10000,
            5'b10100,
            5'b11000,
            5'b11100
        };
        emit({
             funct5[roll(9)],
             2'b00,
             pick_src(),
             RegData,
             ((roll(2)) != 0) ? 3'b011 : 3'b010,
             rd,
             7'b0101111
             });
      end
    endcase
    last_rd = rd;
  endfunction

  protected function void emit_control();
    int unsigned pick;
    int unsigned skip = 1 + roll(4);
    pick = roll(3);
    unique case (pick)
      0:
      emit(b_type(
           13'(4 * (skip + 1)),
           pick_src(),
           pick_src(),
           ((roll(
               2
           )) != 0) ? 3'(4 + roll(
               4
           )) : 3'(roll(
               2))
           ));
      1: begin  // jal forward
        bit [20:0] off = 21'(4 * (skip + 1));
        emit({off[20], off[10:1], off[11], off[19:12], pick_rd(), 7'b1101111});
      end
      default: begin  // auipc + jalr over `skip` instructions
        bit [4:0] rd = pick_rd();
        emit({20'h0, rd, 7'b0010111});
        emit(i_type(12'(4 * (skip + 1)), rd, 3'b000, pick_rd(), 7'b1100111));
      end
    endcase
    // Instructions that the branch may skip.
    for (int unsigned i = 0; i < skip; i++) emit_alu();
  endfunction

  protected function void emit_system();
    int unsigned pick;
    bit [11:0] csrs[4] = '{12'h340, 12'h140, 12'hB00, 12'hB02};
    bit [4:0] rd = pick_rd();
    pick = roll(6);
    unique case (pick)
      0: emit(32'h0000_0073);  // ecall
      1: emit(32'h0010_0073);  // ebreak
      2: emit(32'hFFFF_FFFF);  // illegal
      3: emit(32'h0000_100F);  // fence.i
      default: begin
        bit [11:0] csr = csrs[roll(4)];
        bit [ 2:0] f3 = 3'(1 + roll(3));
        if (csr[11:8] == 4'hB) f3 = 3'b010;  // counters: read only (rs1 = x0 below)
        emit(i_type(
             csr,
             (csr[11:8] == 4'hB) ? 5'd0 : pick_src(),
             ((roll(
                 2
             )) != 0) ? f3 : f3 | 3'b100,
             rd,
             7'b1110011
             ));
        last_rd = rd;
      end
    endcase
  endfunction

  // Writes the handler, the program and its data; returns the entry.
  function bit [63:0] generate_program();
    int unsigned pick;
    // Handler: mepc += instruction length; mret.
    pc = HandlerAddr;
    emit(i_type(12'h341, 5'd0, 3'b010, 5'd30, 7'b1110011));  // csrr x30, mepc
    emit(i_type(12'h0, 5'd30, 3'b101, 5'd29, 7'b0000011));  // lhu x29, 0(x30)
    emit(i_type(12'h3, 5'd29, 3'b111, 5'd29, 7'b0010011));  // andi x29, x29, 3
    emit(i_type(12'h2, 5'd30, 3'b000, 5'd30, 7'b0010011));  // addi x30, x30, 2
    emit(i_type(12'hFFD, 5'd29, 3'b000, 5'd29, 7'b0010011));  // addi x29, x29, -3
    emit(b_type(13'd8, 5'd0, 5'd29, 3'b001));  // bnez x29, +8
    emit(i_type(12'h2, 5'd30, 3'b000, 5'd30, 7'b0010011));  // addi x30, x30, 2
    emit(i_type(12'h341, 5'd30, 3'b001, 5'd0, 7'b1110011));  // csrw mepc, x30
    emit(32'h3020_0073);  // mret
    for (int unsigned i = 0; i < DataBytes; i += 8) mem.write(DataBase + i, 8, {rnd32(), rnd32()});
    pc = CodeBase;
    emit_la(5'd30, HandlerAddr);
    emit(i_type(12'h305, 5'd30, 3'b001, 5'd0, 7'b1110011));  // csrw mtvec, x30
    emit_la(RegData, DataBase);
    for (int r = 1; r < 29; r++) begin
      emit({20'(rnd32()), 5'(r), 7'b0110111});  // lui
      emit(i_type(12'(rnd32()), 5'(r), 3'b000, 5'(r), 7'b0010011));
    end
    void'($value$plusargs("random_mem_order=%d", mem_order_pct));
    for (int unsigned i = 0; i < n_instr; i++) begin
      if (mem_order_pct != 0 && (roll(100)) < mem_order_pct) begin
        bit [31:0] words[$];
        wh_rand_mem_seq::burst(words);
        foreach (words[w]) emit(words[w]);
        continue;
      end
      pick = roll(24);
      unique case (pick)
        0, 1, 2, 3, 4: emit_alu();
        5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16: emit_mem();
        17, 18, 19: emit_control();
        20, 21: emit_rvc();
        default: emit_system();
      endcase
    end
    emit_la(5'd30, TohostAddr);
    emit(i_type(12'h1, 5'd0, 3'b000, 5'd29, 7'b0010011));  // li x29, 1
    emit(s_type(12'h0, 5'd29, 5'd30, 3'b011));  // sd x29, 0(x30)
    emit(32'h0000_006F);  // j .
    return CodeBase;
  endfunction

endclass
