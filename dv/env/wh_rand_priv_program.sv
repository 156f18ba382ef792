// Random privileged program: M-mode setup, Sv39 page tables and random S- and U-mode
// segments, written straight into a memory from a fixed seed (wh_rand_program::roll and
// rnd32, one call per field).
// Layout (physical; virtual where translated):
//   0x8000_0000  M-mode setup: mtvec (direct or vectored, drawn per seed), PMP (below),
//                medeleg and mideleg (a random nonempty choice each), mie (the six standard
//                interrupts), stvec (direct or vectored), counter enables, menvcfg (STCE and
//                ADUE drawn per seed), a counter of pairs formed that does not count in M
//                (mhpmevent3 with MINH), satp with a random ASID, loads, stores and an AMO
//                with mstatus.MPRV set (MPP = S, then U: translated and checked as S and U),
//                random x1..x23; then an ECALL, whose handler enters the first segment.
//   0x8000_4000  M-mode trap handler (after a table of 32 jumps to it when vectored);
//                0x8000_6000 exit: MPRV accesses again, then a store to tohost of 1 (pass),
//                or of fail code 2 when no pair formed in S or U (with grouping on).
// PMP: four entries, in priority order: pool page 3 read-only (NAPOT), pool page 2 with a
// per-seed choice of no access, RW or RX (TOR over entries 1 and 2), then all memory RWX
// (NAPOT). The M-mode accesses are not restricted (no L bit).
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
// Segments (wh_rand_priv_body) take their data base in an accessible mapping seven times in
// eight (the 1 GiB page whose U bit fits the segment's mode, on pool pages 0 and 1), else in
// any window; S segments rewrite the windows' leaf entries at run time (through the page
// tables' address in the 1 GiB page S may access). Segments end with an ECALL; the table
// lists `entries` visits in random order, each with its mode (now and then the other one,
// whose fetch faults), the status bits SIE, SUM and MXR, and software interrupts to raise
// (SSIP; STIP without Sstc). Handlers:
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
  // Vectored trap vectors: 32 jumps to the handler, which follows them.
  localparam int unsigned VectorEntries = 32;
  localparam bit [63:0] VectorBytes = 64'h80;
  // mstatus fields of the MPRV accesses.
  localparam int unsigned MstatusMpp = 11;
  localparam int unsigned MstatusMprv = 17;
  // PMP: pool page 3 read-only, pool page 2 with a choice per seed.
  localparam int unsigned PmpReadOnlyPage = 3;
  localparam int unsigned PmpChoicePage = 2;
  localparam bit [7:0] PmpR = 8'h01;
  localparam bit [7:0] PmpW = 8'h02;
  localparam bit [7:0] PmpX = 8'h04;
  localparam bit [7:0] PmpTor = 8'h08;
  localparam bit [7:0] PmpNapot = 8'h18;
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
  bit m_vectored;
  bit s_vectored;
  bit [7:0] pmp_choice;  // permissions of pool page PmpChoicePage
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
    m_vectored = (wh_rand_program::roll(2)) != 0;
    s_vectored = (wh_rand_program::roll(2)) != 0;
    unique case (wh_rand_program::roll(
        3
    ))
      0: pmp_choice = 8'h0;
      1: pmp_choice = PmpR | PmpW;
      default: pmp_choice = PmpR | PmpX;
    endcase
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
      body.pte_window_va.push_back(WindowVa + 64'(w) * 4096);
      body.pte_slot_va.push_back(s_view(pt.leaf_slot(WindowVa + 64'(w) * 4096, 0)));
    end
    // Entries S-mode may write into a window's leaf: any pool page, the permissions above,
    // U, and A or D clear now and then.
    for (int unsigned k = 0; k < 16; k++) begin
      bit [7:0] f = choices[wh_rand_program::roll(7)] | wh_rand_page_table::PteV;
      int unsigned page = wh_rand_program::roll(DataPages);
      if (wh_rand_program::roll(2) == 0) f |= u;
      if (wh_rand_program::roll(4) == 0) f &= ~wh_rand_page_table::PteD;
      if (wh_rand_program::roll(6) == 0) f &= ~wh_rand_page_table::PteA;
      body.pte_values.push_back(wh_rand_page_table::pte(DataPool + 64'(page) * 4096, f));
    end
    for (int unsigned i = 0; i < DataPages * 4096; i += 8)
    mem.write(DataPool + i, 8, {wh_rand_program::rnd32(), wh_rand_program::rnd32()});
  endfunction

  // The address in S-mode of physical address pa (in the 1 GiB page without U).
  protected function bit [63:0] s_view(bit [63:0] pa);
    return (giga_user ? GigaHighVa : GigaVa) + (pa - GigaPa);
  endfunction

  // The data base of a segment: seven times in eight on pool pages 0 and 1 through the 1 GiB
  // page whose U bit fits the mode, else any data address.
  protected function bit [63:0] pick_data_va(bit s_mode, output bit accessible);
    bit user_page_is_low = giga_user;  // GigaVa carries U when giga_user is set
    bit [63:0] giga = (s_mode ^ user_page_is_low) ? GigaVa : GigaHighVa;
    accessible = wh_rand_program::roll(8) != 0;
    if (!accessible) return data_vas[wh_rand_program::roll(data_vas.size())];
    return giga + (DataPool - GigaPa) + 64'(wh_rand_program::roll(
        2
    )) * 4096 + 64'(wh_rand_program::roll(
        4
    )) * 256;
  endfunction

  // A table of VectorEntries jumps at pc to the handler that follows it.
  protected function void emit_vectors();
    bit [63:0] handler = e.pc + VectorBytes;
    for (int unsigned i = 0; i < VectorEntries; i++) begin
      bit [20:0] off = 21'(handler - e.pc);
      e.emit({off[20], off[10:1], off[11], off[19:12], 5'd0, 7'b1101111});  // j handler
    end
  endfunction

  // Loads, stores and an AMO with mstatus.MPRV set and MPP = S, then U, at data bases of
  // that mode (a fault goes to the M handler, which skips the access). Uses x1..x5.
  protected function void emit_mprv_accesses();
    for (int m = 0; m < 2; m++) begin
      bit s_mode = m == 0;
      bit user_page_is_low = giga_user;
      bit [63:0] base = ((s_mode ^ user_page_is_low) ? GigaVa : GigaHighVa) +
          (DataPool - GigaPa) + 64'(wh_rand_program::roll(
          2
      )) * 4096;
      e.emit_li(T0, 32'h3);
      slli(T0, MstatusMpp);
      e.emit(wh_rand_program::csr_op(12'h300, T0, 3'b011, 5'd0));  // csrc mstatus, MPP
      e.emit_li(T0, (32'(s_mode) << MstatusMpp) | (32'h1 << MstatusMprv));
      e.emit(wh_rand_program::csr_op(12'h300, T0, 3'b010, 5'd0));  // csrs mstatus, MPP, MPRV
      e.emit_li(T1, 32'(base));
      for (int k = 0; k < 6; k++) begin
        bit [11:0] off = 12'((wh_rand_program::roll(32)) * 8);
        bit [ 4:0] r = 5'(1 + k % 5);
        unique case (wh_rand_program::roll(
            3
        ))
          0: e.emit(wh_rand_program::i_type(off, T1, 3'(wh_rand_program::roll(4)), r, 7'b0000011));
          1: e.emit(wh_rand_program::s_type(off, r, T1, 3'(wh_rand_program::roll(4))));
          default: e.emit({5'b00000, 2'b00, r, T1, 3'b011, r, 7'b0101111});  // amoadd.d
        endcase
      end
      e.emit_li(T0, 32'h1);
      slli(T0, MstatusMprv);
      e.emit(wh_rand_program::csr_op(12'h300, T0, 3'b011, 5'd0));  // csrc mstatus, MPRV
    end
  endfunction

  // The four PMP entries (see the header).
  protected function void emit_pmp();
    bit [63:0] ro = DataPool + 64'(PmpReadOnlyPage) * 4096;
    bit [63:0] lo = DataPool + 64'(PmpChoicePage) * 4096;
    bit [31:0] cfg = {PmpNapot | PmpR | PmpW | PmpX, PmpTor | pmp_choice, 8'h0, PmpNapot | PmpR};
    li_csr(12'h3B0, 32'((ro >> 2) | 64'h1FF));  // pmpaddr0: NAPOT 4 KiB
    li_csr(12'h3B1, 32'(lo >> 2));  // pmpaddr1: TOR base
    li_csr(12'h3B2, 32'((lo + 4096) >> 2));  // pmpaddr2: TOR top
    li_csr(12'h3B3, 32'hFFFF_FFFF);  // pmpaddr3: all ones (NAPOT, all memory)
    li_csr(12'h3A0, cfg);
  endfunction

  protected function void emit_setup();
    e.pc = CodeBase;
    e.va_delta = '0;
    e.emit_la(T0, MHandlerAddr);
    e.emit(wh_rand_program::i_type(12'(m_vectored), T0, 3'b110, T0, 7'b0010011));  // ori MODE
    csrw(12'h305, T0);  // mtvec
    emit_pmp();
    li_csr(12'h14D, 32'hFFFF_FFFF);  // stimecmp: all ones before STCE
    li_csr(12'h302, 32'(medeleg));
    li_csr(12'h303, 32'(mideleg));
    li_csr(12'h304, 32'hAAA);  // mie
    li_csr(12'h105, 32'(SCodeVa) | 32'(s_vectored));  // stvec: the start of the S code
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
    emit_mprv_accesses();
    for (int r = 1; r < 24; r++) e.emit_li(5'(r), wh_rand_program::rnd32());
    e.emit(32'h0000_0073);  // ecall: the handler enters the first segment
  endfunction

  protected function void emit_exit();
    e.pc = ExitAddr;
    e.va_delta = '0;
    emit_mprv_accesses();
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
    if (s_vectored) emit_vectors();
    traps.emit_s(TableVa, TableVa + AckOffset, entries, SCodeVa - SCodePa);
    s_next = (e.pc + SegmentAlign) & ~(SegmentAlign - 1);
    body.sstc = sstc;
    body.alias_delta = AliasVa - SCodeVa;
    body.draws = draws;
    for (int unsigned i = 0; i < n_segments; i++) begin
      segment_t s;
      s.s_mode = (i % 2) == 0;
      s.data_va = pick_data_va(s.s_mode, body.data_accessible);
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
        "segments %0d entries %0d sstc %0d adue %0d medeleg 0x%h mideleg 0x%h loops %0d %s",
        n_segments,
        entries,
        sstc,
        adue,
        medeleg[15:0],
        mideleg[15:0],
        body.loops,
        $sformatf(
            "memory loops %0d patches %0d pte updates %0d vectored m %0d s %0d pmp page2 0x%h",
            body.mem_loops,
            body.patches,
            body.pte_updates,
            m_vectored,
            s_vectored,
            pmp_choice
        )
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
    if (m_vectored) emit_vectors();
    traps.emit_m(TablePa, ack_addr(), entries, ExitAddr);
    emit_setup();
    emit_exit();
    return CodeBase;
  endfunction

endclass
