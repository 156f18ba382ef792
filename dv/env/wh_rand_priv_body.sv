// Random instruction stream of one S- or U-mode segment of the random privileged program:
// the draws of wh_rand_program (ALU, M, loads, stores and AMOs at the segment's data base in
// x31, forward branches and jumps, compressed operations), with registers x1..x23 only, and
// * an address computed just before its load or store;
// * counted loops of dependent single-cycle ALU operations (loop counter x24), run 8 to 39
//   times, so that MOP pointers train and pairs form;
// * counted loops of loads, stores and AMOs at the data base (with a few ALU operations), run
//   4 to 15 times, where the data base is one the segment's mode may access (a loop at a
//   faulting base would retire mostly handler instructions), so that a quarter or more of
//   the retirements are loads, stores and AMOs;
// * LR/SC pairs on the data base, sometimes with an ALU operation between them;
// * in S-mode, page tables changed at run time: a leaf entry of a data window rewritten
//   (another pool page, other permissions, U, A or D), through the page-table pool's
//   mapping, then SFENCE.VMA (all addresses, or the window's) and a load through the window;
// * in S-mode, code written at run time: a random ALU instruction stored through a writable
//   alias of the code (`alias_delta` bytes above it) or at its own address, FENCE.I, then the
//   patched word, which held another instruction when the program was loaded;
// * system operations: EBREAK, an illegal word, FENCE.I, reads of cycle, time and instret
//   (allowed or not by mcounteren/scounteren), sscratch and mscratch accesses, MRET and SRET
//   (illegal here); in S-mode also sstatus.SIE set or cleared, sip.SSIP set, stimecmp set a
//   few ticks ahead (with Sstc), SFENCE.VMA in its four forms (then a load, whose walk the
//   second SFENCE.VMA may race), and WFI.
// x25 is a temporary of these sequences; x26..x30 belong to the trap handlers.
class wh_rand_priv_body extends wh_rand_program;

  localparam bit [4:0] RegLoop = 5'd24;
  localparam bit [4:0] RegTmp = 5'd25;
  localparam int unsigned StreamRegs = 23;

  bit s_mode;
  bit sstc;  // menvcfg.STCE: S-mode may write stimecmp
  bit data_accessible;  // the segment's data base is one its mode may load and store at
  bit [63:0] alias_delta;  // S-mode code: a writable alias at pc + va_delta + alias_delta
  // Per segment: draws of the stream.
  int unsigned draws = 400;
  // Counts of what was emitted (for the report).
  int unsigned loops;
  int unsigned mem_loops;
  int unsigned patches;
  int unsigned pte_updates;
  // Data windows whose leaf entries S-mode rewrites: the window's VA, the VA (in S-mode) of
  // its leaf entry, and the entries it may write (full PTE values).
  bit [63:0] pte_window_va[$];
  bit [63:0] pte_slot_va[$];
  bit [63:0] pte_values[$];

  function new(wh_sparse_mem mem);
    super.new(mem);
    n_regs = StreamRegs;
  endfunction

  protected function void emit_loop();
    int unsigned body = 3 + roll(6);
    int unsigned iters = 8 + roll(32);
    bit [63:0] top;
    emit(i_type(12'(iters), 5'd0, 3'b000, RegLoop, 7'b0010011));  // li x24, iters
    top = pc;
    for (int unsigned i = 0; i < body; i++) begin
      bit [4:0] rd = pick_rd();
      bit [4:0] rs2 = 5'(roll(n_regs + 1));
      bit [2:0] f3 = (roll(2) == 0) ? 3'b000 : 3'(4 + roll(4));  // add, xor, or, and
      if (roll(3) == 0) emit(i_type(12'(rnd32()), last_rd, 3'b000, rd, 7'b0010011));
      else emit(r_type(7'b0, rs2, last_rd, f3, rd, 7'b0110011));
      last_rd = rd;
    end
    emit(i_type(12'hFFF, RegLoop, 3'b000, RegLoop, 7'b0010011));  // addi x24, x24, -1
    emit(b_type(13'(top - pc), 5'd0, RegLoop, 3'b001));  // bnez x24, top
    loops++;
  endfunction

  // A counted loop of memory accesses at the data base: loads of every size, stores, AMOs
  // and a few ALU operations on the loaded values.
  protected function void emit_mem_loop();
    int unsigned body = 3 + roll(6);
    int unsigned iters = 4 + roll(12);
    bit [4:0] amo_funct5[4] = '{5'b00001, 5'b00000, 5'b01000, 5'b11100};
    bit [63:0] top;
    emit(i_type(12'(iters), 5'd0, 3'b000, RegLoop, 7'b0010011));  // li x24, iters
    top = pc;
    for (int unsigned i = 0; i < body; i++) begin
      bit [4:0] rd = pick_rd();
      bit [2:0] size = 3'(roll(4));
      bit [11:0] off = 12'((roll(32)) * 8);
      int unsigned kind = roll(10);
      if (kind < 5) begin  // load, signed or unsigned
        bit [2:0] f3 = (size != 3'd3 && roll(2) == 0) ? (size | 3'b100) : size;
        emit(i_type(off, RegData, f3, rd, 7'b0000011));
        last_rd = rd;
      end else if (kind < 8) begin
        emit(s_type(off, pick_src(), RegData, size));
      end else if (kind < 9) begin  // AMO at the data base (aligned)
        emit({
             amo_funct5[roll(4)],
             2'b00,
             pick_src(),
             RegData,
             (roll(2) != 0) ? 3'b011 : 3'b010,
             rd,
             7'b0101111
             });
        last_rd = rd;
      end else begin
        emit(r_type(7'b0, 5'(roll(n_regs + 1)), last_rd, 3'b000, rd, 7'b0110011));  // add
        last_rd = rd;
      end
    end
    emit(i_type(12'hFFF, RegLoop, 3'b000, RegLoop, 7'b0010011));  // addi x24, x24, -1
    emit(b_type(13'(top - pc), 5'd0, RegLoop, 3'b001));  // bnez x24, top
    mem_loops++;
  endfunction

  // S-mode: a data window's leaf entry rewritten, SFENCE.VMA, a load through the window.
  protected function void emit_pte_update();
    int unsigned w = roll(pte_window_va.size());
    bit [63:0] value = pte_values[roll(pte_values.size())];
    bit [4:0] rd = pick_rd();
    emit_li(RegTmp, 32'(value));
    emit_li(RegLoop, 32'(pte_slot_va[w]));
    emit(s_type(12'd0, RegTmp, RegLoop, 3'b011));  // sd x25, 0(x24)
    emit_li(RegTmp, 32'(pte_window_va[w]));
    if (roll(2) == 0) emit({7'b0001001, 5'd0, 5'd0, 3'b000, 5'd0, 7'b1110011});  // all
    else emit({7'b0001001, 5'd0, RegTmp, 3'b000, 5'd0, 7'b1110011});  // the window's page
    emit(i_type(12'((roll(32)) * 8), RegTmp, 3'(roll(4)), rd, 7'b0000011));
    last_rd = rd;
    pte_updates++;
  endfunction

  protected function void emit_lr_sc();
    bit [4:0] rd = pick_rd();
    bit [4:0] rs = pick_rd();
    bit dw = (roll(2)) != 0;
    bit [2:0] f3 = dw ? 3'b011 : 3'b010;
    emit({5'b00010, 2'(rnd32()), 5'd0, RegData, f3, rd, 7'b0101111});  // lr
    if (roll(2) == 0) emit_alu();
    emit({5'b00011, 2'(rnd32()), pick_src(), RegData, f3, rs, 7'b0101111});  // sc
    last_rd = rs;
  endfunction

  // A random ALU instruction that cannot trap.
  protected function bit [31:0] alu_word();
    bit [4:0] rd = pick_rd();
    bit [4:0] rs1 = 5'(roll(n_regs + 1));
    bit [4:0] rs2 = 5'(roll(n_regs + 1));
    bit [2:0] f3s[4] = '{3'b000, 3'b100, 3'b110, 3'b111};  // add, xor, or, and
    bit [2:0] f3 = f3s[roll(4)];
    if (roll(2) == 0) return i_type(12'(rnd32()), rs1, f3, rd, 7'b0010011);
    return r_type(7'b0, rs2, rs1, f3, rd, 7'b0110011);
  endfunction

  // The store goes through the alias or, every other time, to the code's own address (the
  // S code page is writable too), where a pair formed on an earlier visit may begin: the
  // patched word is followed by a consumer of its result.
  protected function void emit_patch();
    bit [31:0] word = alu_word();
    bit [63:0] slot;
    // li x25, word (2); la x24, the slot or its alias (2); sw; fence.i; slot.
    slot = pc + va_delta + 4 * 6;
    emit_li(RegTmp, word);
    emit_la(RegLoop, slot + ((patches % 2 == 0) ? alias_delta : 64'h0));
    emit(s_type(12'd0, RegTmp, RegLoop, 3'b010));
    emit(32'h0000_100F);  // fence.i
    emit(alu_word());  // replaced at run time
    emit(r_type(7'b0, pick_src(), word[11:7], 3'b000, pick_rd(), 7'b0110011));  // add
    patches++;
  endfunction

  // An address computed just before its load or store (a pair candidate whose tail may fault
  // on the data window's permissions).
  protected function void emit_addr_pair();
    bit [11:0] off = 12'((roll(32)) * 8);
    bit [ 2:0] size = 3'(roll(4));
    emit(i_type(off, RegData, 3'b000, RegTmp, 7'b0010011));  // addi x25, x31, off
    if (roll(2) == 0) emit(i_type(12'd0, RegTmp, size, pick_rd(), 7'b0000011));
    else emit(s_type(12'd0, pick_src(), RegTmp, size));
  endfunction

  protected function void emit_priv_system();
    int unsigned pick = roll(s_mode ? 16 : 9);
    bit [11:0] csrs[5] = '{12'h140, 12'h340, 12'hC00, 12'hC01, 12'hC02};
    bit [4:0] rd = pick_rd();
    unique case (pick)
      0: emit(32'h0010_0073);  // ebreak
      1: emit(32'hFFFF_FFFF);  // illegal
      2: emit(32'h0000_100F);  // fence.i
      3: emit(s_mode ? 32'h3020_0073 : 32'h1020_0073);  // mret in S, sret in U: illegal
      4, 5, 6, 7, 8: begin
        bit [11:0] a = csrs[roll(5)];
        bit [ 2:0] f3 = 3'(1 + roll(3));
        if (a[11:8] == 4'hC) f3 = 3'b010;
        emit(csr_op(a, (a[11:8] == 4'hC) ? 5'd0 : pick_src(), f3, rd));
        last_rd = rd;
      end
      9: emit(csr_op(12'h100, 5'd2, (roll(2) == 0) ? 3'b110 : 3'b111, 5'd0));  // SIE
      10: emit(csr_op(12'h144, 5'd2, 3'b110, 5'd0));  // csrsi sip, SSIP
      11, 12: begin
        if (sstc) begin  // stimecmp = time + 1..32 ticks
          emit(csr_op(12'hC01, 5'd0, 3'b010, RegTmp));
          emit(i_type(12'(1 + roll(32)), RegTmp, 3'b000, RegTmp, 7'b0010011));
          emit(csr_op(12'h14D, RegTmp, 3'b001, 5'd0));
        end else emit(csr_op(12'h144, 5'd2, 3'b110, 5'd0));
      end
      13: begin  // sfence.vma rs1, rs2 (x0 or the data base / a register), a load, again
        bit [4:0] rs1 = (roll(2) == 0) ? 5'd0 : RegData;
        bit [4:0] rs2 = (roll(2) == 0) ? 5'd0 : pick_src();
        emit({7'b0001001, rs2, rs1, 3'b000, 5'd0, 7'b1110011});
        emit(i_type(12'((roll(32)) * 8), RegData, 3'b011, pick_rd(), 7'b0000011));
        emit({7'b0001001, 5'd0, 5'd0, 3'b000, 5'd0, 7'b1110011});
      end
      14: emit(32'h1050_0073);  // wfi
      default: emit_patch();
    endcase
  endfunction

  // One segment at pc: the data base in x31, the stream, an environment call.
  function void emit_segment(bit [63:0] data_va);
    emit_li(RegData, 32'(data_va));
    for (int unsigned i = 0; i < draws; i++) begin
      int unsigned pick = roll(33);
      unique case (pick)
        0, 1, 2, 3, 4, 5: emit_alu();
        6, 7, 8, 9, 10, 11: emit_mem();
        12, 13, 14: emit_control();
        15, 16: emit_rvc();
        17: emit_loop();
        18, 19, 20, 21, 22, 23, 24: begin
          if (data_accessible) emit_mem_loop();
          else emit_mem();
        end
        25: emit_lr_sc();
        26, 27: emit_addr_pair();
        28: begin
          if (s_mode && pte_window_va.size() != 0) emit_pte_update();
          else emit_mem();
        end
        default: emit_priv_system();
      endcase
    end
    emit(32'h0000_0073);  // ecall: next segment
  endfunction

endclass
