// Part 4 of tb_rob, directed: privileged state from the RISC-V privileged architecture
// ("Machine Interrupt Registers", "Machine Environment Configuration Register",
// "Supervisor Timer Register" of Sstc, "Physical Memory Protection", "Machine Counter-Enable
// Register", "Machine Counter-Inhibit Register", the Sscofpmf extension) and the custom
// registers of doc/registers.rst (mbuserr, interrupt 24). Addresses and field positions are
// written here from those documents. Included inside module tb_rob.

// CSR addresses (privileged specification, CSR listing; mbuserr: doc/registers.rst).
localparam csr_addr_t A_SENVCFG = 12'h10A;
localparam csr_addr_t A_STIMECMP = 12'h14D;
localparam csr_addr_t A_MENVCFG = 12'h30A;
localparam csr_addr_t A_PMPCFG0 = 12'h3A0;
localparam csr_addr_t A_PMPADDR0 = 12'h3B0;
localparam csr_addr_t A_MBUSERR = 12'h7C1;
localparam csr_addr_t A_SCOUNTOVF = 12'hDA0;
localparam csr_addr_t A_MCONFIGPTR = 12'hF15;
localparam xlen_t IntBit = 64'h8000_0000_0000_0000;  // mcause/scause interrupt bit

// Counters of the counter-enable cases; interrupt causes in priority order.
int unsigned cnt_list[] = '{0, 1, 2, 3, 10, 31};
int unsigned prio_order[] = '{11, 3, 7, 9, 1, 5, 13, 24};

// Retirements per privilege, counted by the bench from the commit port and the privilege
// output (the reference for the counters' mode filters). The commit port shows a retirement
// the cycle after its decision, when an xRET's new privilege is already out: each retirement
// is counted in the privilege of the cycle before the broadcast.
int unsigned n_ret_priv[4];

priv_e priv_prev;

always @(negedge clk) begin
  if (!rst) begin
    for (int k = 0; k < CW; k++) begin
      if (cm.valid[k]) n_ret_priv[int'(priv_prev)]++;
    end
  end
  priv_prev = ctrl.priv;
end

initial begin
  berr.valid = 1'b0;
  berr.kind  = BUS_ERR_STORE;
  berr.addr  = '0;
end

task automatic wait_cycles(int unsigned n);
  repeat (n) next_cycle();
endtask

// One ordinary instruction; expects an interrupt with cause `cause` to `target`, taken
// before it (it is never completed), in `p` (M: mcause, S: scause).
task automatic expect_irq(string what, int unsigned cause, xlen_t target, priv_e p);
  rob_alloc_t e  [$];
  rob_id_t    ids[$];
  logic       f;
  xlen_t      pc;
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  settle(f, pc);
  expect_eq({what, ": interrupt taken"}, 64'(f), 1);
  expect_eq({what, ": target"}, pc, target);
  rd((p == PRIV_M) ? CSR_MCAUSE : CSR_SCAUSE);
  expect_eq({what, ": cause"}, rv, IntBit | 64'(cause));
  expect_eq({what, ": privilege"}, 64'(ctrl.priv), 64'(p));
endtask

// One ordinary instruction that must retire without an interrupt.
task automatic expect_no_irq(string what);
  rob_alloc_t e  [$];
  rob_id_t    ids[$];
  logic       f;
  xlen_t      pc;
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
  settle(f, pc);
  expect_eq({what, ": no interrupt"}, 64'(f), 0);
endtask

task automatic expect_legal(string what, csr_addr_t a, logic write, logic legal);
  xlen_t r;
  logic  ill;
  logic  trp;
  xlen_t pc;
  csr_instr(a, write ? OP_CSRRW : OP_CSRRS, '0, write, r, ill, trp, pc);
  expect_eq(what, 64'(!ill), 64'(legal));
endtask

// The access in privilege p (entered from M with MRET), then back to M.
task automatic legal_in(priv_e p, string what, csr_addr_t a, logic write, logic legal);
  go_priv(p);
  expect_legal(what, a, write, legal);
  if (ctrl.priv != PRIV_M) to_m();
endtask

// From S or U back to M with an ECALL (medeleg must not delegate it).
task automatic to_m();
  logic  f;
  xlen_t pc;
  xlen_t at;
  sys_instr(OP_ECALL, f, pc, at);
  expect_eq("ECALL back to M", 64'(ctrl.priv), 64'(PRIV_M));
endtask

task automatic set_mie_global(logic on);
  rd(CSR_MSTATUS);
  csr_write(CSR_MSTATUS, on ? (rv | 64'h8) : (rv & ~64'h8));
endtask

// ---------------------------------------------------------------------------------------
// mip: SEIP, STIP, SSIP, read-only machine bits; synchronized lines
// ---------------------------------------------------------------------------------------
task automatic mip_cases();
  xlen_t r;
  logic  ill;
  logic  trp;
  xlen_t pc;
  csr_write(CSR_MIE, 64'h0);
  csr_write(CSR_MIDELEG, 64'h0);
  csr_write(CSR_MIP, 64'h0);
  // An input line is not seen in the cycle it changes: it is synchronized first.
  sys.irq_m_ext = 1'b1;
  rd(CSR_MIP);
  expect_eq("MEIP not seen in the cycle the line rises", rv & 64'h800, 64'h0);
  wait_cycles(4);
  rd(CSR_MIP);
  expect_eq("MEIP follows the line", rv & 64'h800, 64'h800);
  sys.irq_m_ext = 1'b0;
  wait_cycles(4);
  rd(CSR_MIP);
  expect_eq("MEIP follows the line down", rv & 64'h800, 64'h0);
  // Machine-level bits are read-only in mip.
  sys.irq_m_timer = 1'b0;
  csr_write(CSR_MIP, 64'h888);
  rd(CSR_MIP);
  expect_eq("MEIP, MTIP, MSIP not writable", rv & 64'h888, 64'h0);
  // SEIP: reads are the software bit OR the line; CSRRS/CSRRC write the software bit only.
  sys.irq_s_ext = 1'b1;
  wait_cycles(4);
  csr_instr(CSR_MIP, OP_CSRRS, 64'h2, 1'b1, r, ill, trp, pc);
  expect_eq("csrrs mip reads SEIP from the line", r & 64'h200, 64'h200);
  rd(CSR_MIP);
  expect_eq("csrrs mip sets SSIP", rv & 64'h202, 64'h202);
  csr_instr(CSR_MIP, OP_CSRRC, 64'h2, 1'b1, r, ill, trp, pc);
  sys.irq_s_ext = 1'b0;
  wait_cycles(4);
  rd(CSR_MIP);
  expect_eq("SEIP does not stick after csrrs/csrrc with the line high", rv & 64'h202, 64'h0);
  csr_write(CSR_MIP, 64'h200);
  rd(CSR_MIP);
  expect_eq("software SEIP", rv & 64'h200, 64'h200);
  sys.irq_s_ext = 1'b1;
  wait_cycles(4);
  csr_instr(CSR_MIP, OP_CSRRC, 64'h200, 1'b1, r, ill, trp, pc);
  rd(CSR_MIP);
  expect_eq("csrrc clears the software SEIP, the line still reads", rv & 64'h200, 64'h200);
  sys.irq_s_ext = 1'b0;
  wait_cycles(4);
  rd(CSR_MIP);
  expect_eq("SEIP low once the line drops", rv & 64'h200, 64'h0);
  // STIP (menvcfg.STCE = 0) and SSIP are software-writable in mip.
  csr_write(CSR_MIP, 64'h22);
  rd(CSR_MIP);
  expect_eq("STIP and SSIP written through mip", rv & 64'h22, 64'h22);
  // sip: only delegated bits are visible; SSIP writable there, STIP and SEIP read-only.
  rd(CSR_SIP);
  expect_eq("sip without delegation reads 0", rv, 64'h0);
  csr_write(CSR_MIDELEG, 64'h222);
  rd(CSR_SIP);
  expect_eq("sip shows delegated STIP and SSIP", rv & 64'h222, 64'h22);
  csr_write(CSR_SIP, 64'h0);
  rd(CSR_MIP);
  expect_eq("sip clears SSIP only", rv & 64'h22, 64'h20);
  csr_write(CSR_MIDELEG, 64'h0);
  csr_write(CSR_SIP, 64'h2);
  rd(CSR_MIP);
  expect_eq("sip does not write an undelegated SSIP", rv & 64'h2, 64'h0);
  csr_write(CSR_MIP, 64'h0);
endtask

// ---------------------------------------------------------------------------------------
// menvcfg, senvcfg, mconfigptr, Sstc, counter enables
// ---------------------------------------------------------------------------------------
task automatic env_cases();
  // menvcfg (RV64): FIOM 0, CBIE 5:4, CBCFE 6, CBZE 7, ADUE 61, PBMTE 62, STCE 63.
  rd(A_MENVCFG);
  expect_eq("menvcfg reset", rv, 64'h0);
  csr_write(A_MENVCFG, '1);
  rd(A_MENVCFG);
  expect_eq("menvcfg implemented fields", rv, 64'hE000_0000_0000_00F1);
  expect_eq("menvcfg on the control interface", ctrl.menvcfg, 64'hE000_0000_0000_00F1);
  csr_write(A_MENVCFG, 64'h20);
  rd(A_MENVCFG);
  expect_eq("menvcfg.CBIE = 10 (reserved) keeps CBIE", rv, 64'h30);
  csr_write(A_MENVCFG, 64'h10);
  rd(A_MENVCFG);
  expect_eq("menvcfg.CBIE = 01", rv, 64'h10);
  csr_write(A_MENVCFG, 64'h0);
  csr_write(A_SENVCFG, '1);
  rd(A_SENVCFG);
  expect_eq("senvcfg implemented fields", rv, 64'hF1);
  expect_eq("senvcfg on the control interface", ctrl.senvcfg, 64'hF1);
  csr_write(A_SENVCFG, 64'h0);
  rd(A_MCONFIGPTR);
  expect_eq("mconfigptr reads 0", rv, 64'h0);
  expect_legal("mconfigptr read", A_MCONFIGPTR, 1'b0, 1'b1);
  expect_legal("mconfigptr write is illegal", A_MCONFIGPTR, 1'b1, 1'b0);

  // stimecmp: legal in M; in S only with menvcfg.STCE and mcounteren.TM; never in U.
  csr_write(CSR_MCOUNTEREN, 64'h0);
  csr_write(CSR_SCOUNTEREN, 64'h0);
  csr_write(CSR_MEDELEG, 64'h0);
  expect_legal("stimecmp in M", A_STIMECMP, 1'b0, 1'b1);
  legal_in(PRIV_S, "stimecmp in S, STCE 0 TM 0", A_STIMECMP, 1'b0, 1'b0);
  csr_write(A_MENVCFG, 64'h8000_0000_0000_0000);
  legal_in(PRIV_S, "stimecmp in S, STCE 1 TM 0", A_STIMECMP, 1'b0, 1'b0);
  csr_write(CSR_MCOUNTEREN, 64'h2);
  legal_in(PRIV_S, "stimecmp in S, STCE 1 TM 1", A_STIMECMP, 1'b1, 1'b1);
  csr_write(CSR_SCOUNTEREN, 64'h2);
  legal_in(PRIV_U, "stimecmp in U", A_STIMECMP, 1'b0, 1'b0);
  csr_write(A_MENVCFG, 64'h0);
  legal_in(PRIV_S, "stimecmp in S, STCE 0 TM 1", A_STIMECMP, 1'b0, 1'b0);

  // STIP follows time >= stimecmp with STCE set, and is read-only in mip then.
  sys.time_value = 64'd1000;
  csr_write(A_MENVCFG, 64'h8000_0000_0000_0000);
  csr_write(A_STIMECMP, 64'd1010);
  rd(A_STIMECMP);
  expect_eq("stimecmp reads back", rv, 64'd1010);
  wait_cycles(3);
  rd(CSR_MIP);
  expect_eq("STIP clear while time < stimecmp", rv & 64'h20, 64'h0);
  csr_write(CSR_MIP, 64'h20);
  rd(CSR_MIP);
  expect_eq("STIP not writable in mip with STCE", rv & 64'h20, 64'h0);
  sys.time_value = 64'd1010;
  wait_cycles(3);
  rd(CSR_MIP);
  expect_eq("STIP set when time = stimecmp", rv & 64'h20, 64'h20);
  csr_write(CSR_MIP, 64'h0);
  rd(CSR_MIP);
  expect_eq("STIP not cleared through mip with STCE", rv & 64'h20, 64'h20);
  // Delegated supervisor timer from the comparison, taken in U to S; S moves stimecmp on.
  csr_write(CSR_MIDELEG, 64'h20);
  csr_write(CSR_MIE, 64'h20);
  go_priv(PRIV_U);
  expect_irq("Sstc timer in U", 5, Stvec, PRIV_S);
  csr_write(A_STIMECMP, 64'd5000);
  wait_cycles(3);
  rd(CSR_SIP);
  expect_eq("STIP clear after the S-mode stimecmp write", rv & 64'h20, 64'h0);
  to_m();
  // STCE cleared: STIP is the software bit again, which the writes above left at 0.
  csr_write(A_MENVCFG, 64'h0);
  rd(CSR_MIP);
  expect_eq("STCE 0: STIP is the software bit", rv & 64'h20, 64'h0);
  csr_write(CSR_MIP, 64'h20);
  rd(CSR_MIP);
  expect_eq("STCE 0: STIP set through mip", rv & 64'h20, 64'h20);
  csr_write(CSR_MIP, 64'h0);
  rd(CSR_MIP);
  expect_eq("STCE 0: STIP cleared through mip", rv & 64'h20, 64'h0);
  rd(CSR_TIME);
  expect_eq("time reads the platform time", rv, 64'd1010);
  csr_write(CSR_MIE, 64'h0);
  csr_write(CSR_MIDELEG, 64'h0);

  // Counter enables: in S a counter needs its mcounteren bit; in U also its scounteren bit.
  foreach (cnt_list[c]) begin
    for (int en = 0; en < 4; en++) begin
      for (int p = 0; p < 2; p++) begin
        logic m_en;
        logic s_en;
        m_en = en[0];
        s_en = en[1];
        csr_write(CSR_MCOUNTEREN, 64'(m_en) << cnt_list[c]);
        csr_write(CSR_SCOUNTEREN, 64'(s_en) << cnt_list[c]);
        legal_in((p == 0) ? PRIV_S : PRIV_U, $sformatf(
                 "counter %0d in %s, mcounteren %0d scounteren %0d",
                 cnt_list[c],
                 (p == 0) ? "S" : "U",
                 m_en,
                 s_en
                 ), CSR_CYCLE + csr_addr_t'(cnt_list[c]), 1'b0, m_en && (p == 0 || s_en));
      end
    end
  end
  csr_write(CSR_MCOUNTEREN, 64'h0);
  csr_write(CSR_SCOUNTEREN, 64'h0);
endtask

// ---------------------------------------------------------------------------------------
// PMP (PmpRegions entries, 4 KiB grain)
// ---------------------------------------------------------------------------------------
task automatic pmp_cases();
  int unsigned n;
  xlen_t       ones_addr;
  n         = PmpRegions;
  ones_addr = 64'h003F_FFFF_FFFF_FFFF;  // pmpaddr holds physical address bits 55:2
  rd(A_PMPCFG0);
  expect_eq("pmpcfg0 reset", rv, 64'h0);
  expect_legal("pmpcfg1 is illegal on RV64", A_PMPCFG0 + 12'd1, 1'b0, 1'b0);
  expect_legal("pmpcfg3 is illegal on RV64", A_PMPCFG0 + 12'd3, 1'b0, 1'b0);
  expect_legal("pmpcfg2 is legal", A_PMPCFG0 + 12'd2, 1'b1, 1'b1);
  expect_legal("pmpcfg14 is legal", A_PMPCFG0 + 12'd14, 1'b1, 1'b1);
  expect_legal("pmpaddr63 is legal", A_PMPADDR0 + 12'd63, 1'b1, 1'b1);
  rd(A_PMPADDR0 + 12'd63);
  expect_eq("pmpaddr63 reads 0", rv, 64'h0);
  // OFF: bits G-1:0 (9:0) read 0; NAPOT: bits G-2:0 (8:0) read 1; the stored bits remain.
  csr_write(A_PMPADDR0, '1);
  rd(A_PMPADDR0);
  expect_eq("pmpaddr0 under OFF", rv, ones_addr & ~64'h3FF);
  csr_write(A_PMPCFG0, 64'h18);
  rd(A_PMPCFG0);
  expect_eq("pmp0cfg NAPOT", rv & 64'hFF, 64'h18);
  rd(A_PMPADDR0);
  expect_eq("pmpaddr0 under NAPOT", rv, ones_addr);
  expect_eq("pmp_addr[0] on the control interface", 64'(ctrl.pmp_addr[0]), ones_addr);
  expect_eq("pmp_cfg[0] on the control interface", 64'(ctrl.pmp_cfg[0]), 64'h18);
  csr_write(A_PMPADDR0, 64'h0);
  rd(A_PMPADDR0);
  expect_eq("pmpaddr0 = 0 under NAPOT reads the 4 KiB grain", rv, 64'h1FF);
  csr_write(A_PMPADDR0, 64'h200);
  csr_write(A_PMPCFG0, 64'h08);
  rd(A_PMPADDR0);
  expect_eq("TOR: bit 9 stored but read 0", rv, 64'h0);
  csr_write(A_PMPCFG0, 64'h18);
  rd(A_PMPADDR0);
  expect_eq("NAPOT again: bit 9 reads back", rv, 64'h3FF);
  // WARL: NA4 is not selectable with G >= 1 (written as NAPOT), R = 0 W = 1 drops W,
  // bits 6:5 read 0.
  csr_write(A_PMPCFG0, 64'h10);
  rd(A_PMPCFG0);
  expect_eq("NA4 written as NAPOT", rv & 64'hFF, 64'h18);
  csr_write(A_PMPCFG0, 64'h0000_0000_0006_0302);
  rd(A_PMPCFG0);
  expect_eq("R=0 W=1 drops W", rv, 64'h0000_0000_0004_0300);
  csr_write(A_PMPCFG0, 64'h60);
  rd(A_PMPCFG0);
  expect_eq("pmpcfg bits 6:5 read 0", rv, 64'h0);
  // Entries past the implemented ones read 0 (bringup-min: 8 entries, pmpcfg2 is empty).
  csr_write(A_PMPCFG0 + 12'd2, 64'h0101_0101_0101_0101);
  rd(A_PMPCFG0 + 12'd2);
  expect_eq("pmpcfg2", rv, (n > 8) ? 64'h0101_0101_0101_0101 : 64'h0);
  csr_write(A_PMPCFG0 + 12'd2, 64'h0);
  csr_write(A_PMPADDR0 + 12'(n - 1), 64'hABC00);
  rd(A_PMPADDR0 + 12'(n - 1));
  expect_eq("last implemented pmpaddr", rv, 64'hABC00);
  csr_write(A_PMPADDR0 + 12'(n), 64'hABC00);
  rd(A_PMPADDR0 + 12'(n));
  expect_eq("first pmpaddr past the implemented ones", rv, 64'h0);
  // Lock: a locked TOR entry protects its pmpcfg byte, its pmpaddr and the preceding
  // pmpaddr; a locked NAPOT entry only its own. Entries 1 (TOR) and 3 (NAPOT) are locked.
  for (int i = 0; i < 4; i++) csr_write(A_PMPADDR0 + 12'(i), 64'h1000 * (i + 1));
  csr_write(A_PMPCFG0, 64'h0000_0000_9800_8900);
  csr_write(A_PMPCFG0, 64'h0000_0000_0101_0101);
  rd(A_PMPCFG0);
  expect_eq("locked pmpcfg bytes unchanged", rv, 64'h0000_0000_9801_8901);
  for (int i = 0; i < 4; i++) csr_write(A_PMPADDR0 + 12'(i), 64'h7000);
  rd(A_PMPADDR0);
  expect_eq("pmpaddr0 below a locked TOR entry", rv, 64'h1000);
  rd(A_PMPADDR0 + 12'd1);
  expect_eq("pmpaddr1 of a locked entry", rv, 64'h2000);
  rd(A_PMPADDR0 + 12'd2);
  expect_eq("pmpaddr2 below a locked NAPOT entry is writable", rv, 64'h7000);
  rd(A_PMPADDR0 + 12'd3);
  expect_eq("pmpaddr3 of a locked NAPOT entry", rv, 64'h4000 | 64'h1FF);
endtask

// ---------------------------------------------------------------------------------------
// mcountinhibit, mode filters, Sscofpmf overflow and LCOFI
// ---------------------------------------------------------------------------------------
task automatic counter_cases();
  xlen_t       a;
  xlen_t       b;
  int unsigned ret0[4];
  int unsigned dm;
  int unsigned ds;
  int unsigned du;
  // mcountinhibit: CY, IR, HPMn writable, TM read-only 0; an inhibited counter holds.
  csr_write(CSR_MCOUNTINHIBIT, '1);
  rd(CSR_MCOUNTINHIBIT);
  expect_eq("mcountinhibit fields", rv, 64'hFFFF_FFFD);
  csr_write(CSR_MHPMEVENT3, 64'(EV_CYCLES));
  rd(CSR_MCYCLE);
  a = rv;
  rd(CSR_MINSTRET);
  b = rv;
  expect_no_irq("retire while inhibited");
  wait_cycles(10);
  rd(CSR_MCYCLE);
  expect_eq("mcycle inhibited", rv, a);
  rd(CSR_MINSTRET);
  expect_eq("minstret inhibited", rv, b);
  rd(CSR_MHPMCOUNTER3);
  a = rv;
  wait_cycles(5);
  rd(CSR_MHPMCOUNTER3);
  expect_eq("mhpmcounter3 inhibited", rv, a);
  csr_write(CSR_MCOUNTINHIBIT, 64'h0);
  wait_cycles(5);
  rd(CSR_MHPMCOUNTER3);
  expect_eq("mhpmcounter3 counts again", 64'(rv > a), 1);

  // Mode filters: hpm3 counts retirements in S only, hpm4 in M only, hpm5 in U only.
  csr_write(CSR_MCOUNTINHIBIT, 64'h38);
  csr_write(CSR_MHPMEVENT3, 64'(EV_INSTRET) | (64'h5 << 60));  // MINH, UINH
  csr_write(CSR_MHPMEVENT3 + 12'd1, 64'(EV_INSTRET) | (64'h3 << 60));  // SINH, UINH
  csr_write(CSR_MHPMEVENT3 + 12'd2, 64'(EV_INSTRET) | (64'h6 << 60));  // MINH, SINH
  rd(CSR_MHPMEVENT3);
  expect_eq("mhpmevent3 keeps MINH and UINH", rv, 64'(EV_INSTRET) | (64'h5 << 60));
  for (int i = 3; i < 6; i++) csr_write(CSR_MHPMCOUNTER3 + 12'(i - 3), 64'h0);
  csr_write(CSR_MCOUNTINHIBIT, 64'h0);
  ret0 = n_ret_priv;
  expect_no_irq("M retirement 1");
  expect_no_irq("M retirement 2");
  go_priv(PRIV_S);
  for (int i = 0; i < 3; i++) expect_no_irq("S retirement");
  to_m();
  go_priv(PRIV_U);
  for (int i = 0; i < 5; i++) expect_no_irq("U retirement");
  to_m();
  csr_write(CSR_MCOUNTINHIBIT, 64'h38);
  dm = n_ret_priv[3] - ret0[3];
  ds = n_ret_priv[1] - ret0[1];
  du = n_ret_priv[0] - ret0[0];
  expect_eq("the filter phase retired in each mode", 64'(dm > 0 && ds == 3 && du == 5), 1);
  rd(CSR_MHPMCOUNTER3);
  expect_eq("hpm3 counts S retirements only", rv, 64'(ds));
  rd(CSR_MHPMCOUNTER3 + 12'd1);
  expect_eq("hpm4 counts M retirements only", rv, 64'(dm));
  rd(CSR_MHPMCOUNTER3 + 12'd2);
  expect_eq("hpm5 counts U retirements only", rv, 64'(du));
  for (int i = 4; i < 6; i++) csr_write(CSR_MHPMEVENT3 + 12'(i - 3), 64'h0);

  // Sscofpmf: a wrap sets OF and LCOFIP; scountovf shows OF; no new LCOFIP while OF is set.
  csr_write(CSR_MIE, 64'h0);
  csr_write(CSR_MIP, 64'h0);
  csr_write(CSR_MHPMEVENT3, 64'(EV_CYCLES));
  csr_write(CSR_MHPMCOUNTER3, -64'd20);
  csr_write(CSR_MCOUNTINHIBIT, 64'h0);
  wait_cycles(30);
  rd(CSR_MHPMEVENT3);
  expect_eq("overflow sets OF", rv, 64'(EV_CYCLES) | (64'h1 << 63));
  rd(CSR_MHPMCOUNTER3);
  expect_eq("counter wrapped", 64'(rv < 64'd100), 1);
  rd(CSR_MIP);
  expect_eq("overflow sets LCOFIP", rv & 64'h2000, 64'h2000);
  rd(A_SCOUNTOVF);
  expect_eq("scountovf in M", rv, 64'h8);
  csr_write(CSR_MIP, 64'h0);
  csr_write(CSR_MHPMCOUNTER3, -64'd10);
  wait_cycles(20);
  rd(CSR_MIP);
  expect_eq("no LCOFIP for an overflow with OF set", rv & 64'h2000, 64'h0);
  // LCOFI taken in M (cause 13).
  csr_write(CSR_MHPMEVENT3, 64'(EV_CYCLES));
  csr_write(CSR_MIE, 64'h2000);
  csr_write(CSR_MHPMCOUNTER3, -64'd30);
  set_mie_global(1'b1);
  expect_irq("LCOFI to M", 13, Mtvec, PRIV_M);
  csr_write(CSR_MIP, 64'h0);
  // LCOFI delegated to S, taken in U; S sees it in sip and clears it there; scountovf in S
  // shows only the counters enabled in mcounteren.
  csr_write(CSR_MIDELEG, 64'h2000);
  rd(CSR_MIDELEG);
  expect_eq("LCOFI delegable", rv, 64'h2000);
  rd(CSR_SIE);
  expect_eq("sie shows LCOFIE", rv, 64'h2000);
  csr_write(CSR_MHPMEVENT3, 64'(EV_CYCLES));
  csr_write(CSR_MCOUNTEREN, 64'h0);
  csr_write(CSR_MHPMCOUNTER3, -64'd60);
  go_priv(PRIV_U);
  expect_irq("LCOFI delegated to S", 13, Stvec, PRIV_S);
  rd(CSR_SIP);
  expect_eq("sip shows LCOFIP", rv & 64'h2000, 64'h2000);
  rd(A_SCOUNTOVF);
  expect_eq("scountovf in S without mcounteren", rv, 64'h0);
  csr_write(CSR_SIP, 64'h0);
  rd(CSR_SIP);
  expect_eq("LCOFIP cleared through sip", rv & 64'h2000, 64'h0);
  to_m();
  csr_write(CSR_MCOUNTEREN, 64'h8);
  go_priv(PRIV_S);
  rd(A_SCOUNTOVF);
  expect_eq("scountovf in S with mcounteren.HPM3", rv, 64'h8);
  to_m();
  csr_write(CSR_MCOUNTEREN, 64'h0);
  csr_write(CSR_MHPMEVENT3, 64'h0);
  csr_write(CSR_MIE, 64'h0);
  csr_write(CSR_MIDELEG, 64'h0);
  csr_write(CSR_MIP, 64'h0);
endtask

// ---------------------------------------------------------------------------------------
// mbuserr and interrupt 24; priority of every interrupt
// ---------------------------------------------------------------------------------------
task automatic bus_error(bus_err_kind_e kind, paddr_t addr);
  berr.valid = 1'b1;
  berr.kind  = kind;
  berr.addr  = addr;
  next_cycle();
  berr.valid = 1'b0;
endtask

task automatic buserr_cases();
  xlen_t rec;
  rd(A_MBUSERR);
  expect_eq("mbuserr reset", rv, 64'h0);
  bus_error(BUS_ERR_WRITEBACK, 40'h12_3456_7890);
  rec = (64'h1 << 63) | (64'(BUS_ERR_WRITEBACK) << 60) | 64'h12_3456_7890;
  rd(A_MBUSERR);
  expect_eq("mbuserr records the error", rv, rec);
  bus_error(BUS_ERR_STORE, 40'h00_8000_0040);
  rd(A_MBUSERR);
  expect_eq("mbuserr keeps the first error", rv, rec);
  rd(CSR_MIP);
  expect_eq("mip bit 24 while the record is valid", rv & (64'h1 << 24), 64'h1 << 24);
  csr_write(A_MBUSERR, 64'h5);
  rd(A_MBUSERR);
  expect_eq("mbuserr ignores a non-zero write", rv, rec);
  // Interrupt 24: machine level, not delegable, vectored at BASE + 4 * 24.
  csr_write(CSR_MIDELEG, '1);
  rd(CSR_MIDELEG);
  expect_eq("interrupt 24 not delegable", rv & (64'h1 << 24), 64'h0);
  csr_write(CSR_MIE, 64'h1 << 24);
  rd(CSR_MIE);
  expect_eq("mie bit 24", rv, 64'h1 << 24);
  csr_write(CSR_MTVEC, Mtvec | 64'h1);
  go_priv(PRIV_U);
  expect_irq("bus-error interrupt from U", 24, Mtvec + 64'd96, PRIV_M);
  csr_write(CSR_MTVEC, Mtvec);
  csr_write(CSR_MIDELEG, 64'h0);
  csr_write(A_MBUSERR, 64'h0);
  rd(A_MBUSERR);
  expect_eq("mbuserr cleared by a write of 0", rv, 64'h0);
  rd(CSR_MIP);
  expect_eq("mip bit 24 clear with the record", rv & (64'h1 << 24), 64'h0);
  bus_error(BUS_ERR_PROTOCOL, 40'h00_0000_1000);
  rd(A_MBUSERR);
  expect_eq("a new error after the clear", rv,
            (64'h1 << 63) | (64'(BUS_ERR_PROTOCOL) << 60) | 64'h1000);

  // Priority of the machine-level interrupts: MEI, MSI, MTI, SEI, SSI, STI, LCOFI, then the
  // bus-error interrupt. All pending and enabled; each one taken is then cleared.
  csr_write(CSR_MIE, 64'h100_2AAA);
  csr_write(CSR_MIP, 64'h2222);
  sys.irq_m_ext   = 1'b1;
  sys.irq_m_soft  = 1'b1;
  sys.irq_m_timer = 1'b1;
  sys.irq_s_ext   = 1'b1;
  wait_cycles(4);
  foreach (prio_order[i]) begin
    go_priv(PRIV_U);
    expect_irq($sformatf("priority %0d", i), prio_order[i], Mtvec, PRIV_M);
    unique case (prio_order[i])
      11: sys.irq_m_ext = 1'b0;
      3:  sys.irq_m_soft = 1'b0;
      7:  sys.irq_m_timer = 1'b0;
      9: begin
        sys.irq_s_ext = 1'b0;
        rd(CSR_MIP);
        csr_write(CSR_MIP, rv & ~64'h200);
      end
      24: csr_write(A_MBUSERR, 64'h0);
      default: begin
        rd(CSR_MIP);
        csr_write(CSR_MIP, rv & ~(64'h1 << prio_order[i]) & 64'h2222);
      end
    endcase
    wait_cycles(4);
  end
  expect_no_irq("every interrupt cleared");
  csr_write(CSR_MIE, 64'h0);
endtask

task automatic csr_phase();
  sys.irq_m_ext   = 1'b0;
  sys.irq_m_timer = 1'b0;
  sys.irq_m_soft  = 1'b0;
  sys.irq_s_ext   = 1'b0;
  wait_cycles(4);
  csr_write(CSR_MEDELEG, 64'h0);
  set_mie_global(1'b0);
  mip_cases();
  env_cases();
  pmp_cases();
  counter_cases();
  buserr_cases();
  time_cases();
endtask

// ---------------------------------------------------------------------------------------
// Platform time crossing (wh_csr_time): a 62.5 MHz-period source clock against the core's
// 100 MHz bench clock; time counts up one a source cycle and jumps now and then (software
// writing mtime). Checked every core cycle out of reset: the crossed value never runs
// backwards, is never ahead of the source, and is at most TimeLagCycles core cycles old.
// Twice in the run (2,000 and 6,000 source cycles out of core reset) the system-clock reset
// alone is asserted for TimeSysRstCycles source cycles (an AXI-side reset; integration guide,
// "Clocks and resets"): the crossed value holds, never runs backwards, and is again at most
// TimeLagCycles old 2 * TimeLagCycles cycles after it.
// ---------------------------------------------------------------------------------------
localparam int unsigned TimeLagCycles = 8;
localparam int unsigned TimeSysRstCycles = 10;
int unsigned t_sys_cycles;
int unsigned t_sys_only;  // source cycles of system-only reset left
int unsigned t_sys_resets;
logic        t_sys_clk;
logic        t_sys_rst;
xlen_t       t_src;
xlen_t       t_dst;
xlen_t       t_hist                                                 [$];
xlen_t       t_last;
int unsigned t_checks;
int unsigned t_jumps;
int unsigned t_since_rst;

initial begin
  t_sys_clk = 1'b0;
  forever #8 t_sys_clk = !t_sys_clk;
end

always @(posedge t_sys_clk) begin
  if (!rst) t_sys_cycles++;
  if (!rst && (t_sys_cycles == 2000 || t_sys_cycles == 6000)) begin
    t_sys_only = TimeSysRstCycles;
    t_sys_resets++;
  end else if (t_sys_only > 0) begin
    t_sys_only--;
  end
  t_sys_rst <= rst || (t_sys_only > 0);
  if ($urandom_range(0, 499) == 0) begin
    t_src <= t_src + 64'd100_000;
    t_jumps++;
  end else begin
    t_src <= t_src + 64'd1;
  end
end

initial begin
  t_src    = 64'd5;
  t_checks = 0;
  t_jumps  = 0;
  t_sys_cycles = 0;
  t_sys_only = 0;
  t_sys_resets = 0;
end

wh_csr_time i_time (
    .clk_i    (clk),
    .rst_i    (rst),
    .time_o   (t_dst),
    .sys_clk_i(t_sys_clk),
    .sys_rst_i(t_sys_rst),
    .time_i   (t_src)
);

always @(negedge clk) begin
  if (rst) begin
    t_hist.delete();
    t_since_rst = 0;
    t_last      = '0;
  end else if (t_sys_rst) begin
    // System-only reset: the value holds and the lag check restarts after it.
    t_hist.delete();
    t_since_rst = 0;
    if (t_dst < t_last)
      fail($sformatf("crossed time ran backwards in a system reset: %0d < %0d", t_dst, t_last));
    t_last = t_dst;
  end else begin
    t_since_rst++;
    t_hist.push_back(t_src);
    if (t_hist.size() > TimeLagCycles) void'(t_hist.pop_front());
    if (t_since_rst > 2 * TimeLagCycles) begin
      t_checks++;
      if (t_dst < t_last) fail($sformatf("crossed time ran backwards: %0d < %0d", t_dst, t_last));
      if (t_dst > t_src) fail($sformatf("crossed time %0d ahead of the source %0d", t_dst, t_src));
      if (t_dst < t_hist[0])
        fail($sformatf(
             "crossed time %0d older than %0d cycles (%0d)", t_dst, TimeLagCycles, t_hist[0]));
    end
    t_last = t_dst;
  end
end

task automatic time_cases();
  expect_eq("time crossing checked every cycle", 64'(t_checks > 20000), 1);
  expect_eq("time crossing saw jumps", 64'(t_jumps > 10), 1);
  expect_eq("time crossing saw system-only resets", 64'(t_sys_resets >= 2), 1);
endtask
