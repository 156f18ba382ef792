// Trigger module CSRs (RISC-V External Debug Support, "Trigger Module"): tselect, tdata1,
// tdata2, tdata3 and tinfo over TriggerCount mcontrol6 address/data match triggers
// (tselect 0..TriggerCount-1) and one icount trigger (tselect TriggerCount). Read: rd_addr_i
// answered combinationally; write: wr_valid_i at the commit of the CSR instruction, the value
// already combined (CSRRS/CSRRC) with the read value. cfg_o gives the mcontrol6 triggers to
// the ROB (execute) and the load-store unit (load, store), enables qualified by the privilege,
// the interrupt enables and debug mode, tdata2 cut to a sized data compare's size; each input
// of that changes only with a pipeline flush (trap, xRET, DRET, a serialising CSR write), so a
// match computed for an instruction in flight stays valid until it retires. medeleg, written
// without a flush, matters only in S-mode, which no instruction behind it reaches unflushed.
// icount: while the trigger counts (count not 0, enabled at the privilege and interrupt
// enables the retiring instruction runs with) at most one instruction retires a cycle
// (icount_one_o); each retirement decrements count (an instruction that traps does not
// retire), and when it reaches 0 the trigger fires, and sets hit, before the next
// instruction (icount_fire_o, with icount_debug_o for action 1) until the trap or the
// debug-mode entry takes it (taken_i).
// Re-entrancy of action 0 (the specification's interrupt-enable option; no tcontrol): such a
// trigger fires in M-mode only while mstatus.MIE is set, and in S-mode, when breakpoints are
// delegated to S, only while mstatus.SIE is set, so the breakpoint handler, entered with the
// enable cleared, does not trigger again.
module wh_csr_trig
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_csr_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_i,
    // CSR read and write
    input  csr_addr_t       rd_addr_i,
    output xlen_t           rd_data_o,
    output logic            rd_hit_o,
    input  logic            wr_valid_i,
    input  csr_addr_t       wr_addr_i,
    input  xlen_t           wr_data_i,
    // Hart state
    input  priv_e           priv_i,
    input  logic            debug_mode_i,
    input  logic            mie_i,           // mstatus.MIE
    input  logic            sie_i,           // mstatus.SIE
    input  logic            bkpt_deleg_i,    // medeleg: breakpoints go to S
    // icount events
    input  logic      [2:0] instret_i,       // instructions retired this cycle
    input  logic            taken_i,         // the pending icount fire is taken
    output logic            icount_one_o,    // retire at most one instruction
    output logic            icount_fire_o,
    output logic            icount_debug_o,
    // Address-match triggers for the units
    output trig_set_t       cfg_o
);

  localparam int unsigned Icount = TriggerCount;

  // ------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------
  typedef struct packed {
    logic        dmode;
    logic        debug;    // action 1
    logic        chain;
    logic        select;   // data compare
    trig_size_e  size;
    trig_match_e match;
    logic        m;
    logic        s;
    logic        u;
    logic        execute;
    logic        store;
    logic        load;
  } mc6_t;

  typedef struct packed {
    logic                        enabled;  // type 3 (else 15: disabled)
    logic                        dmode;
    logic                        hit;      // the trigger fired
    logic                        debug;    // action 1
    logic [IcountCountWidth-1:0] count;
    logic                        m;
    logic                        s;
    logic                        u;
  } icount_t;

  logic    [TselectWidth-1:0] tselect_q;
  mc6_t    [TriggerCount-1:0] mc6_q;
  xlen_t   [TriggerCount-1:0] tdata2_q;
  xlen_t   [TriggerCount-1:0] napot_ign_q;
  icount_t                    icount_q;
  xlen_t                      icount_tdata2_q;
  logic                       pending_q;

  // ------------------------------------------------------------------------------------
  // Read
  // ------------------------------------------------------------------------------------
  function automatic xlen_t mc6_read(mc6_t t);
    xlen_t r;
    r                            = '0;
    // A free trigger reads as mcontrol6 with no access selected (it matches nothing), not as
    // type 15: OpenOCD 0.12 places hardware breakpoints only on triggers that read type 2
    // or 6. A write of another type leaves this state.
    r[Tdata1TypeHi:Tdata1TypeLo] = TrigTypeMcontrol6;
    r[Tdata1Dmode]               = t.dmode;
    r[Mc6ActionLo]               = t.debug;
    r[Mc6Chain]                  = t.chain;
    r[Mc6Select]                 = t.select;
    r[Mc6SizeHi:Mc6SizeLo]       = t.size;
    r[Mc6MatchHi:Mc6MatchLo]     = 4'(t.match);
    r[Mc6M]                      = t.m;
    r[Mc6S]                      = t.s;
    r[Mc6U]                      = t.u;
    r[Mc6Execute]                = t.execute;
    r[Mc6Store]                  = t.store;
    r[Mc6Load]                   = t.load;
    return r;
  endfunction

  function automatic xlen_t icount_read(icount_t t);
    xlen_t r;
    r                              = '0;
    r[Tdata1TypeHi:Tdata1TypeLo]   = t.enabled ? TrigTypeIcount : TrigTypeDisabled;
    r[Tdata1Dmode]                 = t.dmode;
    r[IcountHit]                   = t.hit;
    r[IcountCountHi:IcountCountLo] = t.count;
    r[IcountM]                     = t.m;
    r[IcountS]                     = t.s;
    r[IcountU]                     = t.u;
    r[IcountActionLo]              = t.debug;
    return r;
  endfunction

  logic sel_icount;
  logic sel_mc6;
  logic [$clog2(TriggerCount)-1:0] sel;
  logic [$clog2(TriggerCount)-1:0] sel_next;
  logic [$clog2(TriggerCount)-1:0] sel_prev;

  assign sel_icount = (tselect_q == TselectWidth'(Icount));
  assign sel_mc6    = (tselect_q < TselectWidth'(TriggerCount));
  assign sel        = tselect_q[$clog2(TriggerCount)-1:0];
  assign sel_next   = sel + 1'b1;
  assign sel_prev   = sel - 1'b1;

  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = 1'b1;
    unique case (rd_addr_i)
      CSR_TSELECT: rd_data_o = xlen_t'(tselect_q);
      CSR_TDATA1: begin
        rd_data_o = sel_icount ? icount_read(icount_q) : mc6_read(mc6_q[sel]);
      end
      CSR_TDATA2: rd_data_o = sel_icount ? icount_tdata2_q : tdata2_q[sel];
      CSR_TDATA3: rd_data_o = '0;
      // A free mcontrol6 trigger reads type 6 (it has no type 15); the icount trigger reads
      // type 15 when free.
      CSR_TINFO: begin
        rd_data_o = sel_icount ? ((xlen_t'(1) << TrigTypeIcount) |
                                  (xlen_t'(1) << TrigTypeDisabled)) :
                                 (xlen_t'(1) << TrigTypeMcontrol6);
        rd_data_o[TinfoVersionHi:TinfoVersionLo] = TinfoVersion;
      end
      default: rd_hit_o = 1'b0;
    endcase
  end

  // ------------------------------------------------------------------------------------
  // Write legality (WARL)
  // ------------------------------------------------------------------------------------
  // A trigger with dmode set is written only in debug mode; dmode is set only in debug mode.
  // action 1 needs dmode; other actions and match types other than 0..5 become 0; select 1
  // clears execute (no instruction compare); sizes other than 0, 1, 2, 3 and 5 become 0; a chain
  // from a trigger without dmode to one with dmode is refused (chain cleared, or dmode not
  // set), as is a chain from the last mcontrol6 trigger (the icount trigger does not chain).
  function automatic trig_size_e size_legal(logic [2:0] size);
    unique case (size)
      3'd1:    return TRIG_SIZE_8;
      3'd2:    return TRIG_SIZE_16;
      3'd3:    return TRIG_SIZE_32;
      3'd5:    return TRIG_SIZE_64;
      default: return TRIG_SIZE_ANY;
    endcase
  endfunction

  logic tdata_locked;
  logic new_dmode;
  mc6_t mc6_new;
  logic mc6_refused;
  icount_t icount_new;

  assign tdata_locked = (sel_icount ? icount_q.dmode : (sel_mc6 && mc6_q[sel].dmode)) &&
                        !debug_mode_i;
  assign new_dmode = wr_data_i[Tdata1Dmode] && debug_mode_i;

  always_comb begin
    logic next_dmode;
    logic prev_chain_to_me;
    // sel + 1 and sel - 1 wrap within the index width; the wrapped entries are excluded.
    next_dmode       = (int'(sel) + 1 < int'(TriggerCount)) ? mc6_q[sel_next].dmode : 1'b0;
    prev_chain_to_me = (sel != '0) && mc6_q[sel_prev].chain && !mc6_q[sel_prev].dmode;
    mc6_refused      = new_dmode && prev_chain_to_me;
    mc6_new          = '0;
    if (wr_data_i[Tdata1TypeHi:Tdata1TypeLo] == TrigTypeMcontrol6) begin
      mc6_new.debug = new_dmode && (wr_data_i[Mc6ActionHi:Mc6ActionLo] == 4'd1);
      mc6_new.chain   = wr_data_i[Mc6Chain] && !(next_dmode && !new_dmode) &&
                        (int'(sel) != int'(TriggerCount) - 1);
      mc6_new.match   = (wr_data_i[Mc6MatchHi:Mc6MatchLo] < 4'd6) ?
                        trig_match_e'(wr_data_i[Mc6MatchLo+2:Mc6MatchLo]) : TRIG_MATCH_EQ;
      mc6_new.select = wr_data_i[Mc6Select];
      mc6_new.size = size_legal(wr_data_i[Mc6SizeHi:Mc6SizeLo]);
      mc6_new.m = wr_data_i[Mc6M];
      mc6_new.s = wr_data_i[Mc6S];
      mc6_new.u = wr_data_i[Mc6U];
      mc6_new.execute = wr_data_i[Mc6Execute] && !wr_data_i[Mc6Select];
      mc6_new.store = wr_data_i[Mc6Store];
      mc6_new.load = wr_data_i[Mc6Load];
    end
    mc6_new.dmode = new_dmode;
  end

  always_comb begin
    icount_new = '0;
    if (wr_data_i[Tdata1TypeHi:Tdata1TypeLo] == TrigTypeIcount) begin
      icount_new.enabled = 1'b1;
      icount_new.hit     = wr_data_i[IcountHit];
      icount_new.debug   = new_dmode && (wr_data_i[IcountActionHi:IcountActionLo] == 6'd1);
      icount_new.count   = wr_data_i[IcountCountHi:IcountCountLo];
      icount_new.m       = wr_data_i[IcountM];
      icount_new.s       = wr_data_i[IcountS];
      icount_new.u       = wr_data_i[IcountU];
    end
    icount_new.dmode = new_dmode;
  end

  logic wr_tselect;
  logic wr_tdata1;
  logic wr_tdata2;

  assign wr_tselect = wr_valid_i && (wr_addr_i == CSR_TSELECT);
  assign wr_tdata1  = wr_valid_i && (wr_addr_i == CSR_TDATA1) && !tdata_locked;
  assign wr_tdata2  = wr_valid_i && (wr_addr_i == CSR_TDATA2) && !tdata_locked;

  // tselect keeps its value when written with a trigger number that does not exist.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tselect_q <= '0;
    end else if (wr_tselect && (wr_data_i < xlen_t'(TrigSelects))) begin
      tselect_q <= TselectWidth'(wr_data_i);
    end
  end

  for (genvar i = 0; i < TriggerCount; i++) begin : gen_mc6
    logic selected;
    assign selected = sel_mc6 && (sel == i[$clog2(TriggerCount)-1:0]);

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        mc6_q[i] <= '0;
      end else if (wr_tdata1 && selected && !mc6_refused) begin
        mc6_q[i] <= mc6_new;
      end
    end

    // The NAPOT mask (the trailing ones of tdata2 and the zero above them) is kept with
    // tdata2, so the compare needs no carry chain. tdata2 is software-visible state and
    // resets to 0 (register reference), its mask with it.
    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        tdata2_q[i]    <= '0;
        napot_ign_q[i] <= xlen_t'(1);
      end else if (wr_tdata2 && selected) begin
        tdata2_q[i]    <= wr_data_i;
        napot_ign_q[i] <= wr_data_i ^ (wr_data_i + xlen_t'(1));
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Mode qualification: the units' configuration
  // ------------------------------------------------------------------------------------
  function automatic logic mode_on(logic m, logic s, logic u, logic debug, priv_e p, logic mie,
                                   logic sie, logic bkpt_deleg);
    unique case (p)
      PRIV_M:  return m && (debug || mie);
      PRIV_S:  return s && (debug || sie || !bkpt_deleg);
      default: return u;
    endcase
  endfunction

  // A sized data compare with match 0..3 looks at the low bits of tdata2 only ("match": only
  // the lower N bits of the compare value and of tdata2); the value is zero-extended by the
  // unit, so clearing the upper bits of tdata2 here gives that compare. The register is
  // static between flushes, so the mask is off the units' compare paths.
  function automatic xlen_t tdata2_cmp(logic select, trig_size_e size, trig_match_e match,
                                       xlen_t tdata2);
    logic sized;
    sized = select && (size != TRIG_SIZE_ANY) && (match < TRIG_MATCH_MASK_LO);
    if (!sized) begin
      return tdata2;
    end
    unique case (size)
      TRIG_SIZE_8:  return trig_data(tdata2, MEM_B);
      TRIG_SIZE_16: return trig_data(tdata2, MEM_H);
      TRIG_SIZE_32: return trig_data(tdata2, MEM_W);
      default:      return tdata2;
    endcase
  endfunction

  always_comb begin
    for (int i = 0; i < int'(TriggerCount); i++) begin
      logic on;
      on = !debug_mode_i && mode_on(mc6_q[i].m, mc6_q[i].s, mc6_q[i].u, mc6_q[i].debug, priv_i,
                                    mie_i, sie_i, bkpt_deleg_i);
      cfg_o[i].execute = on && mc6_q[i].execute;
      cfg_o[i].load = on && mc6_q[i].load;
      cfg_o[i].store = on && mc6_q[i].store;
      cfg_o[i].select = mc6_q[i].select;
      cfg_o[i].size = mc6_q[i].size;
      cfg_o[i].match = mc6_q[i].match;
      // A trigger that is off breaks its chain: chained, it still needs a match.
      cfg_o[i].chain = mc6_q[i].chain;
      cfg_o[i].debug = mc6_q[i].debug;
      cfg_o[i].tdata2 = tdata2_cmp(mc6_q[i].select, mc6_q[i].size, mc6_q[i].match, tdata2_q[i]);
      cfg_o[i].napot_ign = napot_ign_q[i];
    end
  end

  // ------------------------------------------------------------------------------------
  // icount
  // ------------------------------------------------------------------------------------
  logic icount_on;
  logic icount_dec;

  assign icount_on = icount_q.enabled && !debug_mode_i && (icount_q.count != '0) && mode_on(
      icount_q.m, icount_q.s, icount_q.u, icount_q.debug, priv_i, mie_i, sie_i, bkpt_deleg_i
  );
  assign icount_dec = icount_on && (instret_i != '0);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      icount_q <= '0;
    end else if (wr_tdata1 && sel_icount) begin
      icount_q <= icount_new;
    end else if (icount_dec) begin
      icount_q.count <= icount_q.count - IcountCountWidth'(1);
      if (icount_q.count == IcountCountWidth'(1)) begin
        icount_q.hit <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      icount_tdata2_q <= '0;
    end else if (wr_tdata2 && sel_icount) begin
      icount_tdata2_q <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pending_q <= 1'b0;
    end else if (taken_i || debug_mode_i) begin
      pending_q <= 1'b0;
    end else if (icount_dec && (icount_q.count == IcountCountWidth'(1))) begin
      pending_q <= 1'b1;
    end
  end

  assign icount_one_o   = icount_on;
  assign icount_fire_o  = pending_q;
  assign icount_debug_o = icount_q.debug;

endmodule
