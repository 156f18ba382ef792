// Random load/store bursts for the random instruction stream: loads and stores of mixed
// sizes (1, 2, 4, 8 bytes, naturally aligned, loads signed or unsigned) to a few
// overlapping addresses, the first 16 bytes of the stream's data region. Most stores take
// their base from a register that a divide makes late (rd = 3; rd = base / rd; rd = rd & 0;
// rd = rd + base), so the loads after them, whose base is ready, read before the store's
// address is known: ordering violations where the bytes intersect (same bytes, a load
// wider or narrower than the store, other sizes, accesses inside a doubleword) and none
// where they do not. The other stores use the ready base, so the loads after them forward
// from the store queue or wait on a partial overlap. Each burst is returned as instruction
// words for the generator to emit; the reference model checks every retirement.
class wh_rand_mem_seq;

  localparam int unsigned HotBytes = 16;
  // Registers of the generator: x29/x30 belong to its trap handler, x31 holds the data base.
  localparam bit [4:0] RegBase = 5'd31;
  localparam int unsigned RegPick = 28;  // x1..x28 may be written

  static function bit [4:0] pick_reg();
    return 5'(1 + wh_rand_program::roll(RegPick));
  endfunction

  // Size code 0..3 and an offset in the hot bytes aligned to it.
  static function void pick_access(output bit [2:0] size, output bit [11:0] off);
    size = 3'(wh_rand_program::roll(4));
    off  = 12'((wh_rand_program::roll(HotBytes)) & ~((1 << size) - 1));
  endfunction

  static function bit [31:0] load_word(bit [4:0] rd, bit [4:0] base);
    bit [ 2:0] size;
    bit [11:0] off;
    bit [ 2:0] f3;
    pick_access(size, off);
    f3 = (size != 3 && (wh_rand_program::roll(2)) != 0) ? (size | 3'b100) : size;
    return wh_rand_program::i_type(off, base, f3, rd, 7'b0000011);
  endfunction

  // One burst: optionally a late base, one or two stores, one to three loads after each.
  static function void burst(ref bit [31:0] words[$]);
    bit [4:0] late = pick_reg();
    bit late_base = (wh_rand_program::roll(4)) != 0;
    int unsigned stores = 1 + wh_rand_program::roll(2);
    if (late_base) begin
      words.push_back(wh_rand_program::i_type(12'd3, 5'd0, 3'b000, late, 7'b0010011
                      ));  // addi late, x0, 3
      words.push_back({7'b0000001, late, RegBase, 3'b101, late, 7'b0110011});  // divu
      words.push_back(wh_rand_program::i_type(12'd0, late, 3'b111, late, 7'b0010011
                      ));  // andi late, late, 0
      words.push_back({7'b0000000, RegBase, late, 3'b000, late, 7'b0110011});  // add
    end
    for (int unsigned s = 0; s < stores; s++) begin
      bit [2:0] size;
      bit [11:0] off;
      bit [4:0] data = pick_reg();
      int unsigned loads = 1 + wh_rand_program::roll(3);
      pick_access(size, off);
      if (data == late) data = 5'(1 + data % RegPick);
      words.push_back(wh_rand_program::s_type(off, data, late_base ? late : RegBase, size));
      for (int unsigned l = 0; l < loads; l++) begin
        bit [4:0] rd = pick_reg();
        if (late_base && rd == late) rd = 5'(1 + rd % RegPick);
        words.push_back(load_word(rd, RegBase));
      end
    end
  endfunction

endclass
