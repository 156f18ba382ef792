// E-Trace checker: reconstructs the program flow from the instruction trace ingress port
// ("Efficient Trace for RISC-V", "Instruction Trace Interface"; the port's meaning as the
// integration document gives it) and the program image, and compares every reconstructed
// instruction address, each trap's cause and tval, and each block's itype, iretire and
// ilastsize with the commit stream (the commit monitor's records, which the scoreboard
// checks against the reference model). The first mismatch ends the run.
//
// Reconstruction per block: its instructions start at iaddr (or, after a sequential end or a
// branch or JAL, at the address the previous block implies); their sizes come from the image
// (the bench memory model at the instruction's virtual address); iretire must end on an
// instruction boundary and ilastsize name the last one's size. Only the last instruction of a
// block may be a branch, jump or xRET, and its itype follows from its encoding (the
// specification's jump classification; 4 or 5 for a branch, whose direction is then checked by
// the next address). Where the image does not hold the retired encoding at that address (a
// paged virtual address, the debug program, code written at run time) the commit record's
// encoding is used and counted in the summary line.
//
// Counters: the records it consumes are counted (retirements, exceptions, interrupts); at the
// end, minstret and the accumulated EV_INSTRET, EV_EXCEPTION and EV_INTERRUPT increments must
// equal them exactly (see check_counters).
class wh_etrace_checker;

  localparam int unsigned Blocks = wh_cfg_pkg::CommitWidth;
  // The bench's trace shows a debug-mode entry as interrupt 16 + dcsr.cause (1 to 5); other
  // interrupt causes at or above 16 (the bus-error interrupt 24) are interrupts.
  localparam bit [4:0] DebugTraceCauseBase = 5'd16;
  localparam bit [4:0] DebugTraceCauseLast = 5'd21;

  static function bit is_debug_entry_cause(bit [4:0] cause);
    return cause >= DebugTraceCauseBase && cause <= DebugTraceCauseLast;
  endfunction

  // itype encodings of the specification's 4-bit form.
  localparam bit [3:0] ItNone = 4'd0;
  localparam bit [3:0] ItException = 4'd1;
  localparam bit [3:0] ItInterrupt = 4'd2;
  localparam bit [3:0] ItReturn = 4'd3;
  localparam bit [3:0] ItBranchNotTaken = 4'd4;
  localparam bit [3:0] ItBranchTaken = 4'd5;
  localparam bit [3:0] ItUninfCall = 4'd8;
  localparam bit [3:0] ItInfCall = 4'd9;
  localparam bit [3:0] ItUninfJump = 4'd10;
  localparam bit [3:0] ItInfJump = 4'd11;
  localparam bit [3:0] ItSwap = 4'd12;
  localparam bit [3:0] ItJumpReturn = 4'd13;
  localparam bit [3:0] ItOtherJalr = 4'd14;
  localparam bit [3:0] ItOtherJal = 4'd15;
  // Marker of classify(): a conditional branch (itype 4 or 5 by its direction).
  localparam bit [3:0] ClassBranch = 4'd6;

  localparam bit [6:0] OpBranch = 7'h63;
  localparam bit [6:0] OpJal = 7'h6F;
  localparam bit [6:0] OpJalr = 7'h67;
  localparam bit [6:0] OpSystem = 7'h73;
  localparam bit [31:0] MretEncoding = 32'h3020_0073;
  localparam bit [31:0] SretEncoding = 32'h1020_0073;
  localparam bit [31:0] DretEncoding = 32'h7B20_0073;
  localparam bit [11:0] CsrMinstret = 12'hB02;
  localparam bit [11:0] CsrMcountinhibit = 12'h320;
  localparam bit [11:0] CsrDcsr = 12'h7B0;

  virtual wh_tb_etrace_if vif;
  virtual wh_tb_trace_if trace_vif;  // the commit trace of the same sample (counter alignment)
  wh_commit_monitor mon;  // mon.etrace_q: the commit stream's records, in order
  wh_sparse_mem image;
  int errors;
  string reason;
  // Summary
  longint unsigned blocks;
  longint unsigned from_record;  // instructions whose size came from the commit record
  longint unsigned itype_seen[16];
  // Flow state: the address the next block must start at, when the previous block gives it.
  protected bit next_known;
  protected bit [63:0] next_pc;
  protected string next_why;
  // Counts from the commit stream, and the core's, taken at the same sample.
  longint unsigned retired;
  longint unsigned exceptions;
  longint unsigned interrupts;
  protected longint unsigned acc_instret;
  protected longint unsigned acc_exception;
  protected longint unsigned acc_interrupt;
  protected longint unsigned snap_minstret;
  protected longint unsigned snap_retired;
  protected longint unsigned snap_exceptions;
  protected longint unsigned snap_interrupts;
  protected longint unsigned snap_instret;
  protected longint unsigned snap_exception;
  protected longint unsigned snap_interrupt;
  protected bit sampled;
  string minstret_off;  // why minstret is not compared (empty: compared)

  function new(virtual wh_tb_etrace_if vif, virtual wh_tb_trace_if trace_vif, wh_commit_monitor mon,
               wh_sparse_mem image);
    this.vif = vif;
    this.trace_vif = trace_vif;
    this.mon = mon;
    this.image = image;
    mon.keep_etrace = 1'b1;
  endfunction

  protected function void fail(string msg);
    errors++;
    if (errors == 1) reason = {"E-Trace: ", msg};
    $display("ETRACE-MISMATCH %0t %s", $time, msg);
  endfunction

  // Type of an instruction that ends a block, from its encoding: ClassBranch for a
  // conditional branch, the jump classification for JAL and JALR, ItReturn for xRET, ItNone
  // for any other instruction.
  static function bit [3:0] classify(bit [31:0] instr, bit rvc);
    bit [4:0] rd;
    bit [4:0] rs1;
    bit link_rd;
    bit link_rs1;
    if (rvc) begin
      rs1 = instr[11:7];
      if (instr[1:0] == 2'b01 && instr[15:13] == 3'b101) return ItInfJump;  // C.J
      if (instr[1:0] == 2'b01 && instr[15:14] == 2'b11) return ClassBranch;  // C.BEQZ, C.BNEZ
      if (instr[1:0] == 2'b10 && instr[15:13] == 3'b100 && instr[6:2] == 5'd0 && rs1 != 5'd0) begin
        link_rs1 = (rs1 == 5'd1) || (rs1 == 5'd5);
        if (!instr[12]) return link_rs1 ? ItJumpReturn : ItUninfJump;  // C.JR
        return (rs1 == 5'd5) ? ItSwap : ItUninfCall;  // C.JALR links x1
      end
      return ItNone;
    end
    rd = instr[11:7];
    rs1 = instr[19:15];
    link_rd = (rd == 5'd1) || (rd == 5'd5);
    link_rs1 = (rs1 == 5'd1) || (rs1 == 5'd5);
    case (instr[6:0])
      OpBranch: return ClassBranch;
      OpJal: begin
        if (link_rd) return ItInfCall;
        return (rd == 5'd0) ? ItInfJump : ItOtherJal;
      end
      OpJalr: begin
        // The target of JALR rd, imm(x0) is the immediate: inferable, classified as JAL.
        if (rs1 == 5'd0) begin
          if (link_rd) return ItInfCall;
          return (rd == 5'd0) ? ItInfJump : ItOtherJal;
        end
        if (link_rd && link_rs1 && rd != rs1) return ItSwap;
        if (link_rd) return ItUninfCall;
        if (link_rs1) return ItJumpReturn;
        return (rd == 5'd0) ? ItUninfJump : ItOtherJalr;
      end
      default: begin
        if (instr == MretEncoding || instr == SretEncoding || instr == DretEncoding)
          return ItReturn;
        return ItNone;
      end
    endcase
  endfunction

  // Target of a conditional branch, JAL (32-bit or compressed) or JALR from x0 at `pc`.
  static function bit [63:0] direct_target(bit [63:0] pc, bit [31:0] i, bit rvc);
    bit [63:0] off;
    if (!rvc && i[6:0] == OpJalr) begin  // JALR rd, imm(x0): the target is the immediate
      return {{52{i[31]}}, i[31:21], 1'b0};
    end
    if (rvc && i[15:13] == 3'b101) begin  // C.J
      off = {{53{i[12]}}, i[8], i[10:9], i[6], i[7], i[2], i[11], i[5:3], 1'b0};
    end else if (rvc) begin  // C.BEQZ, C.BNEZ
      off = {{56{i[12]}}, i[6:5], i[2], i[11:10], i[4:3], 1'b0};
    end else if (i[6:0] == OpJal) begin
      off = {{44{i[31]}}, i[19:12], i[20], i[30:21], 1'b0};
    end else begin
      off = {{52{i[31]}}, i[7], i[30:25], i[11:8], 1'b0};
    end
    return pc + off;
  endfunction

  // A CSR instruction that writes `csr`.
  static function bit writes_csr(bit [31:0] i, bit rvc, bit [11:0] csr);
    if (rvc || i[6:0] != OpSystem || i[13:12] == 2'b00 || i[31:20] != csr) return 1'b0;
    return i[13:12] == 2'b01 || i[19:15] != 5'd0;  // CSRRW(I), or CSRRS/C(I) with a source
  endfunction

  protected function bit next_record(output wh_retire_t r);
    if (mon.etrace_q.size() == 0) return 1'b0;
    r = mon.etrace_q.pop_front();
    return 1'b1;
  endfunction

  protected function void count_retire(wh_retire_t r);
    retired++;
    if (minstret_off != "") return;
    if (writes_csr(r.instr, r.rvc, CsrMinstret)) minstret_off = "the program writes minstret";
    if (writes_csr(r.instr, r.rvc, CsrMcountinhibit))
      minstret_off = "the program writes mcountinhibit";
    if (writes_csr(r.instr, r.rvc, CsrDcsr)) minstret_off = "the program writes dcsr";
  endfunction

  // The instructions of one block; returns 0 after a mismatch. `last` and `last_pc` give
  // its last instruction, `end_pc` the address after it.
  protected function bit walk_block(int b, output bit [31:0] last, output bit last_rvc,
                                    output bit [63:0] last_pc, output bit [63:0] end_pc);
    bit [63:0] pc = vif.iaddr[b];
    int left = int'(vif.iretire[b]);
    last = '0;
    last_rvc = 1'b0;
    last_pc = pc;
    while (left > 0) begin
      wh_retire_t r;
      bit [31:0] word;
      bit rvc;
      bit [3:0] kind;
      if (!next_record(r)) begin
        fail($sformatf("block %0d retires pc 0x%h, the commit stream has no retirement", b, pc));
        return 1'b0;
      end
      if (r.trap) begin
        fail($sformatf(
             "block %0d retires pc 0x%h, the commit stream has a trap (cause %0d) at 0x%h",
             b,
             pc,
             r.cause,
             r.pc
             ));
        return 1'b0;
      end
      if (r.pc != pc) begin
        fail($sformatf(
             "reconstructed pc 0x%h (block %0d, iaddr 0x%h), commit stream 0x%h",
             pc,
             b,
             vif.iaddr[b],
             r.pc
             ));
        return 1'b0;
      end
      word = 32'(image.read(pc, 4));
      rvc  = word[1:0] != 2'b11;
      if (rvc) word = {16'h0, word[15:0]};
      if (rvc != r.rvc || word != r.instr) begin
        word = r.instr;
        rvc  = r.rvc;
        from_record++;
      end
      count_retire(r);
      left -= rvc ? 1 : 2;
      if (left < 0) begin
        fail($sformatf(
             "block %0d: iretire %0d ends inside the 32-bit instruction at 0x%h",
             b,
             vif.iretire[b],
             pc
             ));
        return 1'b0;
      end
      kind = classify(word, rvc);
      if (left > 0 && kind != ItNone) begin
        fail($sformatf(
             "block %0d: instruction 0x%h at 0x%h (itype class %0d) is not its last",
             b,
             word,
             pc,
             kind
             ));
        return 1'b0;
      end
      last = word;
      last_rvc = rvc;
      last_pc = pc;
      pc += rvc ? 64'd2 : 64'd4;
    end
    end_pc = pc;
    if (vif.ilastsize[b] != !last_rvc) begin
      fail($sformatf(
           "block %0d: ilastsize %0d, its last instruction at 0x%h is %0d bits",
           b,
           vif.ilastsize[b],
           last_pc,
           last_rvc ? 16 : 32
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The itype of a block that retired instructions, against its last instruction; sets the
  // address the next block starts at where the encoding gives it.
  protected function bit check_end(int b, bit [31:0] last, bit last_rvc, bit [63:0] last_pc,
                                   bit [63:0] end_pc);
    bit [3:0] it = vif.itype[b];
    bit [3:0] kind = classify(last, last_rvc);
    bit ok;
    if (kind == ClassBranch) ok = (it == ItBranchNotTaken) || (it == ItBranchTaken);
    else if (kind == ItNone) ok = (it == ItNone) || (it == ItException) || (it == ItInterrupt);
    else ok = (it == kind);
    if (!ok) begin
      fail($sformatf(
           "block %0d ends with 0x%h at 0x%h: itype %0d, its encoding gives %s",
           b,
           last,
           last_pc,
           it,
           (kind == ClassBranch) ? "4 or 5" : $sformatf(
               "%0d", kind
           )
           ));
      return 1'b0;
    end
    next_known = 1'b0;
    case (it)
      ItNone, ItBranchNotTaken: begin
        next_known = 1'b1;
        next_pc = end_pc;
        next_why = $sformatf("itype %0d at 0x%h (sequential)", it, last_pc);
      end
      ItBranchTaken, ItInfCall, ItInfJump, ItOtherJal: begin
        next_known = 1'b1;
        next_pc = direct_target(last_pc, last, last_rvc);
        next_why = $sformatf("itype %0d at 0x%h (target from the encoding)", it, last_pc);
      end
      default: ;
    endcase
    return 1'b1;
  endfunction

  // A trap reported on block b (itype 1 or 2) against the commit stream's trap record.
  protected function bit check_trap(int b, bit [63:0] end_pc);
    wh_retire_t r;
    bit [3:0] it = vif.itype[b];
    bit [63:0] at = (vif.iretire[b] == 0) ? vif.iaddr[b] : end_pc;
    if (!next_record(r) || !r.trap) begin
      fail($sformatf("block %0d: itype %0d at 0x%h, the commit stream has no trap there", b, it, at
           ));
      return 1'b0;
    end
    if (r.interrupt != (it == ItInterrupt) || r.cause != vif.cause ||
        (it == ItException && r.tval != vif.tval) || r.pc != at) begin
      fail({
           $sformatf(
               "block %0d: itype %0d cause %0d tval 0x%h at 0x%h; ", b, it, vif.cause, vif.tval, at
           ),
           $sformatf(
               "commit stream %s %0d tval 0x%h at 0x%h",
               r.interrupt ? "interrupt" : "exception",
               r.cause,
               r.tval,
               r.pc
           )
           });
      return 1'b0;
    end
    if (!r.interrupt) exceptions++;
    else if (!is_debug_entry_cause(r.cause)) interrupts++;
    else if (minstret_off == "") minstret_off = "the program enters debug mode (stopcount)";
    next_known = 1'b0;
    return 1'b1;
  endfunction

  protected function void check_block(int b);
    bit [31:0] last;
    bit last_rvc;
    bit [63:0] last_pc;
    bit [63:0] end_pc;
    bit [3:0] it = vif.itype[b];
    blocks++;
    itype_seen[it]++;
    if (next_known && vif.iaddr[b] != next_pc && (vif.iretire[b] != 0 || it == ItException ||
                                                  it == ItInterrupt)) begin
      fail($sformatf(
           "block %0d: iaddr 0x%h, expected 0x%h after %s", b, vif.iaddr[b], next_pc, next_why));
      return;
    end
    end_pc = vif.iaddr[b];
    if (vif.iretire[b] != 0) begin
      if (!walk_block(b, last, last_rvc, last_pc, end_pc)) return;
      if (!check_end(b, last, last_rvc, last_pc, end_pc)) return;
    end else if (it != ItException && it != ItInterrupt) begin
      fail($sformatf("block %0d: itype %0d with iretire 0", b, it));
      return;
    end
    if (it == ItException || it == ItInterrupt) void'(check_trap(b, end_pc));
  endfunction

  protected function void sample ();
    for (int b = 0; b < Blocks && errors == 0; b++) begin
      if (vif.itype[b] != ItNone || vif.iretire[b] != 0) check_block(b);
    end
    // Counter alignment at this sample: the port shows cycle C-2, the commit trace cycle C-1,
    // minstret includes C-1, and the event increments sampled now are those of cycle C.
    snap_minstret = vif.minstret;
    snap_retired = retired;
    snap_exceptions = exceptions;
    snap_interrupts = interrupts;
    if (trace_vif.valid === 1'b1) begin
      snap_retired += trace_vif.iretire;
      if (trace_vif.trap && !trace_vif.interrupt) snap_exceptions++;
      if (trace_vif.trap && trace_vif.interrupt && !is_debug_entry_cause(trace_vif.cause))
        snap_interrupts++;
    end
    snap_instret = acc_instret;
    snap_exception = acc_exception;
    snap_interrupt = acc_interrupt;
    sampled = 1'b1;
    acc_instret += vif.ev_instret;
    acc_exception += vif.ev_exception;
    acc_interrupt += vif.ev_interrupt;
  endfunction

  // One core cycle, called by the bench at each falling clock edge.
  function void tick();
    if (vif.rst !== 1'b1) sample ();
  endfunction

  // The core was reset: flow, counts and queued records start again.
  function void restart();
    mon.etrace_q.delete();
    next_known = 1'b0;
    retired = 0;
    exceptions = 0;
    interrupts = 0;
    acc_instret = 0;
    acc_exception = 0;
    acc_interrupt = 0;
    sampled = 1'b0;
  endfunction

  // End of run: the core's counts at the last sample against the commit stream's. minstret
  // is compared unless the program writes minstret, mcountinhibit or dcsr (inhibit and
  // stopcount); the event increments always. Returns 0 after a mismatch.
  function bit check_counters();
    if (!sampled) begin
      fail("no sample of the counters");
      return 1'b0;
    end
    if (minstret_off == "" && snap_minstret != snap_retired)
      fail($sformatf("minstret %0d, commit stream retired %0d", snap_minstret, snap_retired));
    if (snap_instret != snap_retired)
      fail($sformatf("EV_INSTRET %0d, commit stream retired %0d", snap_instret, snap_retired));
    if (snap_exception != snap_exceptions)
      fail($sformatf(
           "EV_EXCEPTION %0d, commit stream exceptions %0d", snap_exception, snap_exceptions));
    if (snap_interrupt != snap_interrupts)
      fail($sformatf(
           "EV_INTERRUPT %0d, commit stream interrupts %0d", snap_interrupt, snap_interrupts));
    $display("ETRACE blocks=%0d retired=%0d exceptions=%0d interrupts=%0d %s", blocks,
             snap_retired, snap_exceptions, snap_interrupts,
             $sformatf("size_from_record=%0d minstret=%s", from_record,
                       (minstret_off == "") ? "compared" : {"not compared (", minstret_off, ")"}));
    return errors == 0;
  endfunction

endclass
