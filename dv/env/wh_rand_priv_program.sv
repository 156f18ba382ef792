// Random privileged program: M-mode setup, Sv39 page tables and random S- and U-mode
// segments, written straight into a memory from a fixed seed (wh_rand_program::roll and
// rnd32, one call per field).
// Layout (physical; virtual where translated):
//   0x8000_0000  M-mode setup: mtvec, one PMP entry over all memory, medeleg and mideleg (a
//                random nonempty choice each), mie (the six standard interrupts), stvec,
//                counter enables, menvcfg (STCE and ADUE drawn per seed), a counter of pairs
//                formed that does not count in M (mhpmevent3 with MINH), satp with a random
//                ASID, random x1..x23; then an ECALL, whose handler enters the first segment.
//   0x8000_4000  M-mode trap handler; 0x8000_6000 exit: a store to tohost of 1 (pass), or of
//                fail code 2 when no pair formed in S or U (with grouping on).
//   0x8001_0000  tohost.  0x8008_0000 page tables (wh_rand_page_table).
//   0x8010_0000  segment table and the scheduler's acknowledge doubleword; VA 0x0010_0000.
//   0x8020_0000  S code 2 MiB page (VA 0x0020_0000, RWX, not U): S-mode handler, S segments;
//                a writable alias at VA 0x0060_0000 (code written at run time).
//   0x8040_0000  U code 2 MiB page (VA 0x0040_0000, U).
//   0x8060_0000  data pool, 4 pages, reached through the 1 GiB pages VA 0x4000_0000 and
//                VA 0xFFFF_FFFF_8000_0000 -> PA 0x8000_0000 (one U, drawn per seed, the
//                other not) and through eight 4 KiB windows at VA
//                0x1000_0000 + n * 4 KiB on random pool pages (aliases) with random
//                permissions (R, RW, RWX, X only, W only: reserved), U, and A or D clear.
// Segments (wh_rand_priv_body) end with an ECALL; the table lists `entries` visits in random
// order, each with its mode (now and then the other one, whose fetch faults), the status bits
// SIE, SUM and MXR, and software interrupts to raise (SSIP; STIP without Sstc). Handlers:
// wh_rand_trap_gen. Interrupts come from the interrupt scheduler (wh_irq_scheduler) on the
// acknowledge doubleword, from the table's software bits, from the stream (sip, stimecmp).
class wh_rand_priv_program;

  localparam bit [63:0] CodeBase = 64'h8000_0000;
  localparam bit [63:0] MHandlerAddr = 64'h8000_4000;
  localparam bit [63:0] ExitAddr = 64'h8000_6000;
  localparam bit [63:0] TohostAddr = 64'h8001_0000;
  localparam bit [63:0] PtPool = 64'h8008_0000;
  localparam int unsigned PtPages = 32;
  localparam bit [63:0] TablePa = 64'h8010_0000;
  localparam bit [63:0] TableVa = 64'h0010_0000;
  localparam bit [63:0] AckOffset = 64'hF00;
  localparam bit [63:0] SCodePa = 64'h8020_0000;
  localparam bit [63:0] SCodeVa = 64'h0020_0000;
  localparam bit [63:0] UCodePa = 64'h8040_0000;
  localparam bit [63:0] UCodeVa = 64'h0040_0000;
  localparam bit [63:0] AliasVa = 64'h0060_0000;
  localparam bit [63:0] MegaBytes = 64'h20_0000;
  localparam bit [63:0] GigaVa = 64'h4000_0000;
  localparam bit [63:0] GigaPa = 64'h8000_0000;
  localparam bit [63:0] GigaBytes = 64'h4000_0000;
  // A second 1 GiB page in the upper half of the address space (what a 32-bit value of bit 31
  // set gives, sign-extended), on the same memory, with the other U bit.
  localparam bit [63:0] GigaHighVa = 64'hFFFF_FFFF_8000_0000;
  localparam bit [63:0] DataPool = 64'h8060_0000;
  localparam int unsigned DataPages = 4;
  localparam bit [63:0] WindowVa = 64'h1000_0000;
  localparam int unsigned Windows = 8;
  localparam int unsigned MaxEntries = 119;
  localparam bit [63:0] SegmentAlign = 64'h1000;
  localparam bit [11:0] EvMopPaired = 12'd9;
  localparam int unsigned FailNoPairs = 2;
  // Registers of the setup: x30 and x29 (the M handler's).
  localparam bit [4:0] T0 = 5'd30;
  localparam bit [4:0] T1 = 5'd29;

  typedef struct {
    bit [63:0] va;
    bit s_mode;
    bit [63:0] data_va;
  } segment_t;

  wh_sparse_mem mem;
  wh_rand_program e;  // emitter for the M-mode code and the handlers
  wh_rand_priv_body body;
  wh_rand_page_table pt;
  wh_rand_trap_gen traps;
  int unsigned n_segments = 16;
  int unsigned entries = 48;
  int unsigned draws = 150;
  bit require_pairs = 1'b1;
  // Drawn per seed.
  bit sstc;
  bit adue;
  bit giga_user;
  bit [63:0] medeleg;
  bit [63:0] mideleg;
  bit [15:0] asid;
  segment_t segs[$];
  bit [63:0] data_vas[$];

  function new(wh_sparse_mem mem);
    this.mem = mem;
    e = new(mem);
    body = new(mem);
    traps = new(e);
  endfunction

  // Cover points over this program's superpages: the two 2 MiB code pages, the 1 GiB page.
  function wh_rand_priv_cover new_cover();
    wh_rand_priv_cover c = new(SCodeVa, UCodeVa + MegaBytes);
    c.add_giga(GigaVa, GigaVa + GigaBytes);
    c.add_giga(GigaHighVa, GigaHighVa + GigaBytes);
    return c;
  endfunction

  function bit [63:0] ack_addr();
    return TablePa + AckOffset;
  endfunction

  protected function void csrw(bit [11:0] a, bit [4:0] rs);
    e.emit(wh_rand_program::csr_op(a, rs, 3'b001, 5'd0));
  endfunction

  protected function void li_csr(bit [11:0] a, bit [31:0] value);
    e.emit_li(T0, value);
    csrw(a, T0);
  endfunction

  protected function void slli(bit [4:0] rd, int unsigned sh);
    e.emit(wh_rand_program::i_type(12'(sh), rd, 3'b001, rd, 7'b0010011));
  endfunction

  protected function void draw_config();
    bit [4:0] mdel[9] = '{0, 2, 3, 4, 6, 8, 12, 13, 15};
    sstc = (wh_rand_program::roll(2)) != 0;
    adue = (wh_rand_program::roll(2)) != 0;
    giga_user = (wh_rand_program::roll(2)) != 0;
    asid = 16'(wh_rand_program::rnd32());
    medeleg = '0;
    foreach (mdel[i]) if (wh_rand_program::roll(2) == 0) medeleg[mdel[i]] = 1'b1;
    if (medeleg == 0) medeleg[8] = 1'b1;
    mideleg = '0;
    if (wh_rand_program::roll(2) == 0) mideleg[1] = 1'b1;
    if (wh_rand_program::roll(2) == 0) mideleg[9] = 1'b1;
    // STIP delegated only with Sstc: without it only M-mode can clear it.
    if (sstc && wh_rand_program::roll(2) == 0) mideleg[5] = 1'b1;
    if (mideleg == 0) mideleg[1] = 1'b1;
  endfunction

  protected function void build_tables();
    bit [7:0] rw = wh_rand_page_table::PteR | wh_rand_page_table::PteW;
    bit [7:0] ad = wh_rand_page_table::PteA | wh_rand_page_table::PteD;
    bit [7:0] rx = wh_rand_page_table::PteR | wh_rand_page_table::PteX;
    bit [7:0] u = wh_rand_page_table::PteU;
    bit [7:0] choices[7] = '{
        rw | ad,
        rw | ad,
        wh_rand_page_table::PteR | wh_rand_page_table::PteA,
        rw | wh_rand_page_table::PteX | ad,
        wh_rand_page_table::PteX | wh_rand_page_table::PteA,
        wh_rand_page_table::PteW | ad,
        rw | ad
    };
    pt = new(mem, PtPool, PtPages);
    void'(pt.map(TableVa, TablePa, 0, rw | ad));
    void'(pt.map(SCodeVa, SCodePa, 1, rx | ad | wh_rand_page_table::PteW));
    void'(pt.map(UCodeVa, UCodePa, 1, rx | u | wh_rand_page_table::PteA));
    void'(pt.map(AliasVa, SCodePa, 1, rw | ad));
    void'(pt.map(GigaVa, GigaPa, 2, rw | ad | (giga_user ? u : 8'h0)));
    void'(pt.map(GigaHighVa, GigaPa, 2, rw | ad | (giga_user ? 8'h0 : u)));
    for (int unsigned p = 0; p < DataPages; p++) begin
      data_vas.push_back(GigaVa + (DataPool - GigaPa) + 64'(p) * 4096);
      data_vas.push_back(GigaHighVa + (DataPool - GigaPa) + 64'(p) * 4096);
    end
    for (int unsigned w = 0; w < Windows; w++) begin
      bit [7:0] f = choices[wh_rand_program::roll(7)];
      int unsigned page = wh_rand_program::roll(DataPages);
      if (wh_rand_program::roll(2) == 0) f |= u;
      // A or D clear now and then: an update (menvcfg.ADUE) or a page fault.
      if (wh_rand_program::roll(4) == 0) f &= ~wh_rand_page_table::PteD;
      if (wh_rand_program::roll(6) == 0) f &= ~wh_rand_page_table::PteA;
      void'(pt.map(WindowVa + 64'(w) * 4096, DataPool + 64'(page) * 4096, 0, f));
      data_vas.push_back(WindowVa + 64'(w) * 4096);
    end
    for (int unsigned i = 0; i < DataPages * 4096; i += 8)
    mem.write(DataPool + i, 8, {wh_rand_program::rnd32(), wh_rand_program::rnd32()});
  endfunction

  protected function void emit_setup();
    e.pc = CodeBase;
    e.va_delta = '0;
    e.emit_la(T0, MHandlerAddr);
    csrw(12'h305, T0);  // mtvec
    li_csr(12'h3B0, 32'hFFFF_FFFF);  // pmpaddr0: all ones (NAPOT, all memory)
    li_csr(12'h3A0, 32'h1F);  // pmpcfg0: NAPOT, RWX
    li_csr(12'h14D, 32'hFFFF_FFFF);  // stimecmp: all ones before STCE
    li_csr(12'h302, 32'(medeleg));
    li_csr(12'h303, 32'(mideleg));
    li_csr(12'h304, 32'hAAA);  // mie
    li_csr(12'h105, 32'(SCodeVa));  // stvec: the S handler at the start of the S code
    li_csr(12'h306, 32'hF);  // mcounteren: CY, TM, IR, HPM3
    li_csr(12'h106, 32'(wh_rand_program::roll(8)));  // scounteren
    e.emit_li(T0, {29'h0, sstc, 2'b00});
    e.emit(wh_rand_program::i_type(12'(adue), T0, 3'b110, T0, 7'b0010011));  // ori
    slli(T0, 61);
    csrw(12'h30A, T0);  // menvcfg: STCE, ADUE
    e.emit_li(T0, 32'h1);
    slli(T0, 62);
    e.emit(wh_rand_program::i_type(EvMopPaired, T0, 3'b110, T0, 7'b0010011));
    csrw(12'h323, T0);  // mhpmevent3: pairs formed, MINH
    csrw(12'hB03, 5'd0);
    csrw(12'h320, 5'd0);  // mcountinhibit
    e.emit_li(T0, 32'h8);
    slli(T0, 60);
    e.emit_li(T1, 32'(asid));
    slli(T1, 44);
    e.emit(wh_rand_program::r_type(7'b0, T1, T0, 3'b110, T0, 7'b0110011));  // or
    e.emit_li(T1, 32'(pt.root >> 12));
    e.emit(wh_rand_program::r_type(7'b0, T1, T0, 3'b110, T0, 7'b0110011));
    csrw(12'h180, T0);  // satp
    e.emit(32'h1200_0073);  // sfence.vma
    for (int r = 1; r < 24; r++) e.emit_li(5'(r), wh_rand_program::rnd32());
    e.emit(32'h0000_0073);  // ecall: the handler enters the first segment
  endfunction

  protected function void emit_exit();
    e.pc = ExitAddr;
    e.va_delta = '0;
    if (require_pairs) begin
      e.emit(wh_rand_program::csr_op(12'hB03, 5'd0, 3'b010, T1));  // csrr mhpmcounter3
      e.emit(wh_rand_program::r_type(7'b0, T1, 5'd0, 3'b011, T1, 7'b0110011));  // sltu
      e.emit(wh_rand_program::i_type(12'd1, T1, 3'b100, T1, 7'b0010011));  // xori: 1 = none
      e.emit(wh_rand_program::i_type(12'(FailNoPairs), T1, 3'b001, T1, 7'b0010011));  // slli
      e.emit(wh_rand_program::i_type(12'd1, T1, 3'b110, T1, 7'b0010011));  // ori 1
    end else e.emit_li(T1, 32'h1);
    e.emit_la(T0, TohostAddr);
    e.emit(wh_rand_program::s_type(12'h0, T1, T0, 3'b011));
    e.emit(32'h0000_006F);  // j .
  endfunction

  protected function void emit_segments();
    bit [63:0] s_next;
    bit [63:0] u_next = UCodePa;
    // The S handler first, at the start of the S code page (stvec).
    e.pc = SCodePa;
    traps.emit_s(TableVa, TableVa + AckOffset, entries, SCodeVa - SCodePa);
    s_next = (e.pc + SegmentAlign) & ~(SegmentAlign - 1);
    body.sstc = sstc;
    body.alias_delta = AliasVa - SCodeVa;
    body.draws = draws;
    for (int unsigned i = 0; i < n_segments; i++) begin
      segment_t s;
      s.s_mode = (i % 2) == 0;
      s.data_va = data_vas[wh_rand_program::roll(data_vas.size())];
      body.s_mode = s.s_mode;
      body.pc = s.s_mode ? s_next : u_next;
      body.va_delta = s.s_mode ? (SCodeVa - SCodePa) : (UCodeVa - UCodePa);
      s.va = body.pc + body.va_delta;
      body.emit_segment(s.data_va);
      if (s.s_mode) s_next = (body.pc + SegmentAlign) & ~(SegmentAlign - 1);
      else u_next = (body.pc + SegmentAlign) & ~(SegmentAlign - 1);
      segs.push_back(s);
    end
  endfunction

  protected function void write_table();
    mem.write(TablePa, 8, '0);
    mem.write(TablePa + AckOffset, 8, '0);
    for (int unsigned k = 0; k < entries; k++) begin
      segment_t s = segs[wh_rand_program::roll(segs.size())];
      bit s_mode = s.s_mode ^ (wh_rand_program::roll(16) == 0);
      bit [63:0] status = '0;
      bit [63:0] ip = '0;
      bit [63:0] at = TablePa + wh_rand_trap_gen::EntryBase + 64'(k) * wh_rand_trap_gen::EntryBytes;
      if (wh_rand_program::roll(2) == 0) status[1] = 1'b1;  // SIE
      if (wh_rand_program::roll(2) == 0) status[18] = 1'b1;  // SUM
      if (wh_rand_program::roll(4) == 0) status[19] = 1'b1;  // MXR
      if (wh_rand_program::roll(4) == 0) ip[1] = 1'b1;  // SSIP
      if (!sstc && wh_rand_program::roll(4) == 0) ip[5] = 1'b1;  // STIP
      mem.write(at, 8, s.va);
      mem.write(at + 8, 8, status | (s_mode ? 64'h800 : 64'h0));
      mem.write(at + 16, 8, ip);
      mem.write(at + 24, 8, status | (s_mode ? 64'h100 : 64'h0));
    end
  endfunction

  function string describe();
    return $sformatf(
        "segments %0d entries %0d sstc %0d adue %0d medeleg 0x%h mideleg 0x%h loops %0d patches %0d",
        n_segments,
        entries,
        sstc,
        adue,
        medeleg[15:0],
        mideleg[15:0],
        body.loops,
        body.patches
    );
  endfunction

  // Writes the whole program; returns the entry.
  function bit [63:0] generate_program();
    if (entries > MaxEntries) entries = MaxEntries;
    // The first draws after seeding with nearby seeds are alike: skip them.
    repeat (16) void'(wh_rand_program::rnd32());
    draw_config();
    build_tables();
    emit_segments();
    write_table();
    e.pc = MHandlerAddr;
    traps.emit_m(TablePa, ack_addr(), entries, ExitAddr);
    emit_setup();
    emit_exit();
    return CodeBase;
  endfunction

endclass
