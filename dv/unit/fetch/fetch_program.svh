// Random structured program for the fetch bench: leaf functions, functions that call them,
// and a main loop of straight code, counted loops, forward skips, jumps and calls, mixing
// 16-bit and 32-bit encodings so that instructions straddle fetch blocks. Conditional
// branches get a behaviour (loop trip count, periodic pattern, random, always, never) that the
// reference model applies; registers play no part.
class fetch_program;

  localparam longint unsigned Base = 64'h8000_0000;
  localparam int unsigned Parcels = 16384;  // 32 KiB of code space

  typedef enum int {
    BEH_LOOP,
    BEH_PATTERN,
    BEH_RANDOM,
    BEH_ALWAYS,
    BEH_NEVER
  } beh_e;

  bit [15:0] mem[Parcels];
  beh_e beh_kind[int unsigned];  // by parcel index of the branch
  int unsigned beh_param[int unsigned];  // trip count, or pattern {len, bits}
  longint unsigned entry;
  int unsigned pos;
  int unsigned rng;
  longint unsigned funcs[$];
  bit is_target[Parcels];  // a control transfer can land on this parcel

  function new(int unsigned seed);
    rng = seed | 1;
    pos = 0;
    foreach (mem[i]) mem[i] = 16'h0001;  // C.NOP
    foreach (is_target[i]) is_target[i] = 1'b0;
  endfunction

  function int unsigned rnd(int unsigned n);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (n == 0) ? 0 : rng % n;
  endfunction

  function longint unsigned here();
    return Base + 2 * longint'(pos);
  endfunction

  // The boot address: the core ignores bits 1:0 of boot_addr_i (ports page), so a program
  // whose entry is the upper parcel of a word boots at the word and runs the C.NOP that the
  // generators leave in front of such an entry (the gap before it is never written).
  function longint unsigned boot_pc();
    longint unsigned pc = entry & ~longint'(3);
    if ((pc != entry) && (mem[(pc-Base)>>1] != 16'h0001)) begin
      $fatal(1, "fetch program: the parcel before the entry %h is not a C.NOP", entry);
    end
    return pc;
  endfunction

  function void emit16(bit [15:0] p);
    mem[pos] = p;
    pos++;
  endfunction

  function void emit32(bit [31:0] w);
    emit16(w[15:0]);
    emit16(w[31:16]);
  endfunction

  // Encodings
  static function bit [31:0] enc_bne(int off);
    bit [12:0] o = 13'(off);
    return {o[12], o[10:5], 5'd2, 5'd1, 3'b001, o[4:1], o[11], 7'b1100011};
  endfunction
  static function bit [15:0] enc_c_bnez(int off);
    bit [8:0] o = 9'(off);
    return {3'b111, o[8], o[4:3], 3'd1, o[7:6], o[2:1], o[5], 2'b01};
  endfunction
  static function bit [31:0] enc_jal(int off, bit [4:0] rd);
    bit [20:0] o = 21'(off);
    return {o[20], o[10:1], o[11], o[19:12], rd, 7'b1101111};
  endfunction
  static function bit [15:0] enc_c_j(int off);
    bit [11:0] o = 12'(off);
    return {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
  endfunction

  function void filler(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (rnd(2) == 0) begin
        emit16({3'b000, 1'(rnd(2)), 5'(8 + rnd(8)), 5'(rnd(32)), 2'b01});  // C.ADDI
      end else begin
        emit32({12'(rnd(4096)), 5'(rnd(32)), 3'b000, 5'(1 + rnd(31)), 7'b0010011});  // ADDI
      end
    end
  endfunction

  // A conditional branch at the current position to `target`, short form when in range.
  function void cond_branch(longint unsigned target, beh_e kind, int unsigned param);
    int off = int'(longint'(target) - longint'(here()));
    beh_kind[pos]  = kind;
    beh_param[pos] = param;
    if (off >= -256 && off < 256 && rnd(2) == 0) emit16(enc_c_bnez(off));
    else emit32(enc_bne(off));
  endfunction

  function void ret();
    if (rnd(2) == 0) emit16(16'h8082);  // C.JR ra
    else emit32(32'h0000_8067);  // JALR x0, 0(ra)
  endfunction

  function void random_behaviour(output beh_e kind, output int unsigned param);
    int unsigned r = rnd(10);
    if (r < 3) begin
      kind  = BEH_PATTERN;
      param = ((2 + rnd(5)) << 16) | rnd(256);
    end else if (r < 5) begin
      kind  = BEH_RANDOM;
      param = 0;
    end else if (r < 8) begin
      kind  = BEH_ALWAYS;
      param = 0;
    end else begin
      kind  = BEH_NEVER;
      param = 0;
    end
  endfunction

  // Forward skip over filler: the branch is emitted with a placeholder and patched.
  function void skip(bit as_jump);
    int unsigned at = pos;
    bit          short_form = (rnd(2) == 0);
    beh_e        kind;
    int unsigned param;
    if (short_form) emit16(16'h0001);
    else emit32(32'h0000_0013);
    filler(1 + rnd(5));
    is_target[pos] = 1'b1;
    begin
      int off = int'(2 * (longint'(pos) - longint'(at)));
      if (as_jump) begin
        if (short_form) mem[at] = enc_c_j(off);
        else {mem[at+1], mem[at]} = enc_jal(off, 5'd0);
      end else begin
        random_behaviour(kind, param);
        beh_kind[at]  = kind;
        beh_param[at] = param;
        if (short_form) mem[at] = enc_c_bnez(off);
        else {mem[at+1], mem[at]} = enc_bne(off);
      end
    end
  endfunction

  function void call(longint unsigned target);
    emit32(enc_jal(int'(longint'(target) - longint'(here())), (rnd(4) == 0) ? 5'd5 : 5'd1));
    is_target[pos] = 1'b1;
  endfunction

  function void body(int unsigned segments, int unsigned ncallees);
    for (int unsigned s = 0; s < segments; s++) begin
      int unsigned r = rnd(100);
      if (r < 30) begin
        filler(1 + rnd(6));
      end else if (r < 50) begin
        longint unsigned top = here();
        is_target[pos] = 1'b1;
        filler(1 + rnd(5));
        if (rnd(3) == 0) skip(1'b0);
        cond_branch(top, BEH_LOOP, 2 + rnd(7));
      end else if (r < 68) begin
        skip(1'b0);
      end else if (r < 74) begin
        skip(1'b1);
      end else if (r < 78) begin
        // A jump and, right at its target, a short loop: the loop re-enters its block at an
        // offset past the jump, which must then not be predicted.
        longint unsigned top;
        skip(1'b1);
        top = here();
        is_target[pos] = 1'b1;
        filler(1 + rnd(2));
        cond_branch(top, BEH_LOOP, 2 + rnd(5));
      end else if (ncallees != 0) begin
        call(funcs[rnd(ncallees)]);
      end else begin
        filler(2);
      end
    end
  endfunction

  // A single counted loop re-entered by a jump: a periodic pattern that global history can
  // predict exactly once trained.
  function void generate_loop_program(int unsigned trips);
    longint unsigned top;
    pos = 3;
    entry = here();
    is_target[pos] = 1'b1;
    filler(3);
    top = here();
    is_target[pos] = 1'b1;
    filler(4);
    cond_branch(top, BEH_LOOP, trips);
    filler(2);
    emit32(enc_jal(int'(longint'(entry) - longint'(here())), 5'd0));
  endfunction

  // A caller that makes `leaves` leaf calls in a row, two levels deep, called from a loop:
  // the call depth never passes 2, so every return is predictable from the return stack
  // whatever the number of calls. Leaves hold a forward skip of random behaviour, so wrong
  // paths run through returns and calls.
  function void generate_leaf_program(int unsigned leaves);
    longint unsigned caller;
    for (int unsigned f = 0; f < leaves; f++) begin
      pos += rnd(3);
      funcs.push_back(here());
      is_target[pos] = 1'b1;
      filler(2 + rnd(3));
      if (rnd(2) == 0) skip(1'b0);
      ret();
    end
    pos += 1 + rnd(3);
    caller = here();
    is_target[pos] = 1'b1;
    for (int unsigned f = 0; f < leaves; f++) begin
      call(funcs[f]);
      filler(2 + rnd(2));
    end
    ret();
    pos += 1 + rnd(3);
    entry = here();
    is_target[pos] = 1'b1;
    filler(2);
    call(caller);
    filler(1);
    emit32(enc_jal(int'(longint'(entry) - longint'(here())), 5'd0));
  endfunction

  // Coroutine swaps (the unprivileged specification's JALR return-address stack hints: rd and
  // rs1 both link registers, and different, pop then push): a function makes `rounds` rounds
  // of call, swap back (JALR t0, 0(ra)), swap in (JALR ra, 0(t0)) and return, then returns
  // to its caller. The stack depth stays at 2 only if each swap pops then pushes.
  function void generate_coroutine_program(int unsigned rounds);
    longint unsigned co;
    longint unsigned fn;
    pos += 1 + rnd(3);
    co = here();
    is_target[pos] = 1'b1;
    filler(1 + rnd(2));
    emit32(32'h0000_82e7);  // JALR t0, 0(ra)
    is_target[pos] = 1'b1;
    filler(1 + rnd(2));
    ret();
    pos += 1 + rnd(3);
    fn = here();
    is_target[pos] = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      call(co);
      filler(2 + rnd(2));
      emit32(32'h0002_80e7);  // JALR ra, 0(t0)
      is_target[pos] = 1'b1;
      filler(2 + rnd(2));
    end
    ret();
    pos += 1 + rnd(3);
    entry = here();
    is_target[pos] = 1'b1;
    filler(2);
    emit32(enc_jal(int'(longint'(fn) - longint'(here())), 5'd1));
    is_target[pos] = 1'b1;
    filler(1);
    emit32(enc_jal(int'(longint'(entry) - longint'(here())), 5'd0));
  endfunction

  // Branches whose blocks all map to one BTB set: `n` short loops, each in its own block,
  // `stride` bytes apart (the BTB set span), run one after the other in a loop. More loops
  // than ways make the BTB replace entries; the predictor must keep working from the rest.
  function void generate_conflict_program(int unsigned n, int unsigned stride);
    int unsigned     base_pos;
    longint unsigned top;
    pos = 8;
    entry = here();
    is_target[pos] = 1'b1;
    base_pos = pos;
    for (int unsigned k = 0; k < n; k++) begin
      top = here();
      is_target[pos] = 1'b1;
      filler(1);
      cond_branch(top, BEH_LOOP, 3 + rnd(3));
      if (k + 1 < n) begin
        int off = int'(2 * (longint'(base_pos) + longint'((k + 1) * stride / 2) - longint'(pos)));
        emit32(enc_jal(off, 5'd0));
        pos = base_pos + (k + 1) * stride / 2;
      end
    end
    emit32(enc_jal(int'(longint'(entry) - longint'(here())), 5'd0));
  endfunction

  // Straight code of mixed encodings closed by one jump: fetch bandwidth.
  function void generate_stream_program(int unsigned n);
    pos = 1;
    entry = here();
    is_target[pos] = 1'b1;
    filler(n);
    emit32(enc_jal(int'(longint'(entry) - longint'(here())), 5'd0));
  endfunction

  function void generate_program(int unsigned leaves, int unsigned mids,
                                 int unsigned main_segments);
    for (int unsigned f = 0; f < leaves; f++) begin
      pos += rnd(3);  // vary the alignment of entry points
      funcs.push_back(here());
      is_target[pos] = 1'b1;
      body(2 + rnd(4), 0);
      ret();
    end
    for (int unsigned f = 0; f < mids; f++) begin
      pos += rnd(3);
      funcs.push_back(here());
      is_target[pos] = 1'b1;
      body(3 + rnd(5), leaves);
      ret();
    end
    pos += 1 + rnd(3);
    entry = here();
    is_target[pos] = 1'b1;
    body(main_segments, leaves + mids);
    emit32(enc_jal(int'(longint'(entry) - longint'(here())), 5'd0));
  endfunction

  // Code change (as before a FENCE.I): some short conditional branches become a 32-bit ADDI
  // together with the 16-bit ADDI after them, others a 16-bit ADDI. Predictor entries made
  // for the old code then point into an instruction or at a non-branch. Parcels a transfer
  // can land on, and the parcel at `avoid`, are never made the upper half of an instruction.
  function int unsigned patch_code(longint unsigned avoid);
    int unsigned i = 0;
    int unsigned n = 0;
    while (i + 1 < pos) begin
      bit [15:0] lo = mem[i];
      bit [15:0] nx = mem[i+1];
      bit        bnez = (lo[1:0] == 2'b01) && (lo[15:13] == 3'b111);
      bit        addi_next = (nx[1:0] == 2'b01) && (nx[15:13] == 3'b000);
      if (bnez && addi_next && !is_target[i+1] && (here_of(i + 1) != avoid)) begin
        {mem[i+1], mem[i]} = {12'h001, 5'd3, 3'b000, 5'd3, 7'b0010011};  // ADDI x3, x3, 1
        i += 2;
        n++;
      end else if (bnez && rnd(2) == 0) begin
        mem[i] = {3'b000, 1'b0, 5'd10, 5'd1, 2'b01};  // C.ADDI x10, 1
        i += 1;
        n++;
      end else begin
        i += (lo[1:0] == 2'b11) ? 2 : 1;
      end
    end
    return n;
  endfunction

  function longint unsigned here_of(int unsigned idx);
    return Base + 2 * longint'(idx);
  endfunction

  function bit [15:0] parcel(longint unsigned addr);
    longint unsigned idx = (addr - Base) >> 1;
    return (addr >= Base && idx < Parcels) ? mem[idx] : 16'h0000;
  endfunction

endclass
