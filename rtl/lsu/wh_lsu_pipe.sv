// One memory pipe of the load-store unit (pipe 0 also carries stores, AMO, LR, SC and the
// cache-block operations). Stages, for an operation from register read (in_*) or injected
// from a queue (inj_*, taken in a cycle without in_valid_i):
//   X  (S+2): address = base + immediate (base from this cycle's load write-back, byp_*,
//             when its register matches), DTLB lookup, alignment and fault checks, cache
//             request of a cacheable load (T = S+2), queue entry written (x_*), speculative
//             wakeup of a scheduler load (spec_wakeup_o). A DTLB miss leaves the pipe here,
//             its entry waiting for a walk (a store answered dirty_wait: for the ROB head).
//   W  (S+3): a store's completion and address to the ordering check (st_complete_o,
//             w_store_valid_o); store-queue search of a load (w_search_*, with x_dep_i).
//   R  (S+4): load outcome from the search verdict and the cache response: wakeup_o for a
//             value, else the entry's next state (r_lq_upd_o); spec_cancel_o for a load
//             that broadcast in S+2 and has no value now.
//   WB (S+5): register write (wb_*) and completion (complete_o) of loads and results.
// Every stage drops its operation in the cycle a kill names it (branch mask meets kill_mask,
// or flush_all) and clears resolved bits from the mask it passes on. The cache request, the
// DTLB address and the base bypass do not look at the kill: the request of a load killed in
// X is cancelled in W (dc_o.kill, a register); an answer for a load killed later finds its
// stage empty.
module wh_lsu_pipe
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
#(
    parameter mem_map_t MemMap = DefaultMemMap  // physical memory map: cacheable regions
) (
    input logic clk_i,
    input logic rst_i,
    // Operation leaving register read
    input logic in_valid_i,
    input exec_uop_t in_uop_i,
    input xlen_t in_rs1_i,
    input xlen_t in_rs2_i,
    input logic in_st_addr_i,  // a store: the operation carries its address part
    input logic in_st_data_i,  // ... its data part
    input br_mask_t in_mask_i,  // its branch mask, from its load- or store-queue entry
    // Replay or result from the queues
    input logic inj_valid_i,
    input lsu_op_t inj_op_i,
    input xlen_t inj_vaddr_i,
    input logic [63:0] inj_data_i,  // the value of a result (a store replay carries no data)
    input logic inj_err_i,  // result or replayed load: the access faulted on the bus
    output logic inj_taken_o,
    // Load write-backs of this cycle (both pipes), bypassed into the address stage's base;
    // their registers are compared a cycle earlier, in R (byp_r_preg_i)
    input logic [LsuPipes-1:0] byp_valid_i,
    input preg_t [LsuPipes-1:0] byp_r_preg_i,  // destination of the R stage of each pipe
    input xlen_t [LsuPipes-1:0] byp_data_i,
    // Kills and branch resolutions (wh_flush_if, from flops)
    input br_mask_t kill_mask_i,
    input br_mask_t resolve_mask_i,
    input logic flush_all_i,
    // Translation and data cache
    wh_tlb_if.req tlb_o,
    wh_dc_load_if.req dc_o,
    // Address stage: queue entry writes
    output logic x_lq_we_o,
    output logic x_sq_we_o,  // store address half
    output logic x_sq_dwe_o,  // store data half (x_raw_o)
    output lsu_op_t x_op_o,
    output xlen_t x_vaddr_o,
    output paddr_t x_paddr_o,
    output logic x_tlb_wait_o,  // DTLB miss: the entry waits for a walk
    output logic x_tlb_ready_o,  // a walk finished in this cycle: replay at once
    output logic x_dirty_wait_o,  // a store to a page with D clear: replay at the ROB head
    output logic x_exc_o,
    output logic x_uncached_o,
    output logic [63:0] x_raw_o,  // store data as the instruction wrote it
    output logic [7:0] x_mask_o,
    input ss_dep_t x_dep_i,  // store-set prediction of the load in X (by x_op_o.lq_idx)
    // Cache-block operations allowed at this privilege (envcfg), cbo.inval performed as flush
    input cbo_ok_t cbo_ok_i,
    // Loads and stores are not translated (a prefetch hint asks for no walk otherwise)
    input logic untranslated_i,
    input trig_set_t trig_i,  // load/store triggers (wh_lsu_trig, wh_lsu_ldtrig)
    output trig_vec_t x_trig_am_o,  // store address-trigger matches (address half)
    output trig_vec_t x_trig_dm_o,  // store data-trigger matches (data half)
    // Search of the store queue for a load
    output logic w_search_valid_o,
    output paddr_t w_search_paddr_o,
    output logic [7:0] w_search_mask_o,
    output rob_id_t w_search_rob_o,
    output sq_idx_t w_search_sq_o,
    output ss_dep_t w_search_dep_o,
    output br_mask_t w_br_mask_o,  // branch mask of the operation in W
    output logic w_store_valid_o,  // a store passes W (ordering check)
    output logic w_store_line_o,  // ... a cache-block operation: it covers its whole line
    input sq_verdict_e w_verdict_i,
    input logic [63:0] w_fwd_word_i,
    input sq_idx_t w_wait_idx_i,
    input rob_id_t w_wait_rob_i,
    input logic w_wait_cmt_i,  // the store found has committed
    // Load outcome
    output lq_update_t r_lq_upd_o,
    // Completions, register write, wakeup
    output complete_t st_complete_o,
    output wakeup_t wakeup_o,
    output wakeup_t spec_wakeup_o,  // S+2: tag of a scheduler load, assuming a hit
    output logic spec_cancel_o,  // S+4: the broadcast of S+2 is withdrawn
    output logic wb_valid_o,
    output logic wb_byp_valid_o,  // the write-back for the base bypass, without the kill
    output preg_t r_preg_o,  // destination of the operation in R, for the base bypass compare
    output preg_t wb_preg_o,
    output xlen_t wb_data_o,
    output complete_t complete_o,
    // Events
    output logic ev_tlb_miss_o,
    // A speculative wakeup withdrawn (spec_cancel_o), by reason
    output logic ev_cancel_miss_o,
    output logic ev_cancel_conflict_o,
    output logic ev_cancel_tlb_o,
    output logic ev_stlf_o,
    output logic ev_ss_wait_o,  // a load waits for its predicted producer's address
    output logic ev_bus_err_o,  // an access completes with a bus error (access fault)
    output logic ev_load_o,
    output logic ev_store_o
);

  // Exception of an operation, carried to its completion
  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
  } exc_t;

  // ---------------------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------------------
  logic               x_valid_q;
  lsu_op_t            x_op_q;
  xlen_t              x_base_q;
  xlen_t              x_imm_q;
  logic        [63:0] x_data_q;
  logic               x_err_q;
  logic               x_st_addr_q;
  logic               x_st_data_q;

  logic               w_valid_q;
  lsu_op_t            w_op_q;
  xlen_t              w_vaddr_q;
  paddr_t             w_paddr_q;
  exc_t               w_exc_q;
  logic               w_uncached_q;
  logic        [ 7:0] w_mask_q;
  logic        [63:0] w_word_q;
  logic               w_err_q;
  logic               w_dc_q;
  ss_dep_t            w_dep_q;
  trig_vec_t          w_trig_q;  // load address-trigger matches, for the data compare
  logic               dc_kill_q;  // the cache request of T was killed in T: cancel it

  logic               r_valid_q;
  lsu_op_t            r_op_q;
  xlen_t              r_vaddr_q;
  exc_t               r_exc_q;
  logic               r_uncached_q;
  logic        [63:0] r_word_q;
  logic               r_err_q;
  logic               r_dc_q;
  sq_verdict_e        r_verdict_q;
  logic        [63:0] r_fwd_word_q;
  sq_idx_t            r_wait_idx_q;
  rob_id_t            r_wait_rob_q;
  logic               r_wait_cmt_q;
  trig_vec_t          r_trig_q;

  logic               spec1_q;  // a speculative broadcast was made one cycle ago
  logic               spec2_q;  // ... two cycles ago: its load is in R now, or was dropped
  logic               spec_tlb1_q;  // ... and its DTLB lookup missed in X
  logic               r_nack;  // R: the cache refused or did not answer (bank conflict)
  logic               r_miss;  // R: the cache missed
  logic               spec_tlb2_q;

  logic               wb_valid_q;
  logic               wb_rd_q;
  preg_t              wb_preg_q;
  xlen_t              wb_data_q;
  complete_t          wb_cpl_q;
  logic               wb_dchk_q;  // a load value for the data triggers
  mem_size_e          wb_size_q;
  trig_vec_t          wb_trig_q;

  // ---------------------------------------------------------------------------------------
  // Kills: an operation is dropped in the cycle a kill names it: one AND-OR of its branch
  // mask with kill_mask. Every stage register takes the mask with this cycle's resolved bits
  // cleared, so no register holds a bit after the broadcast that resolved it.
  // ---------------------------------------------------------------------------------------
  function automatic logic killed(br_mask_t mask);
    return flush_all_i || br_mask_killed(mask, kill_mask_i);
  endfunction

  function automatic br_mask_t resolved(br_mask_t mask);
    return br_mask_resolve(mask, resolve_mask_i);
  endfunction

  logic x_live;
  logic w_live;
  logic r_live;
  logic wb_live;

  br_mask_t wb_mask_q;

  assign x_live  = x_valid_q && !killed(x_op_q.br_mask);
  assign w_live  = w_valid_q && !killed(w_op_q.br_mask);
  assign r_live  = r_valid_q && !killed(r_op_q.br_mask);
  assign wb_live = wb_valid_q && !killed(wb_mask_q);

  // ---------------------------------------------------------------------------------------
  // Entry into the address stage
  // ---------------------------------------------------------------------------------------
  lsu_op_t in_op;

  always_comb begin
    in_op.kind       = (in_uop_i.fu == FU_ST) ? LK_STORE : LK_LOAD;
    in_op.op         = in_uop_i.op;
    in_op.size       = in_uop_i.mem_size;
    in_op.mem_signed = in_uop_i.mem_signed;
    in_op.rd_valid   = in_uop_i.rd_valid;
    in_op.rd_preg    = in_uop_i.rd_preg;
    in_op.rob_id     = in_uop_i.rob_id;
    in_op.br_mask    = in_mask_i;
    in_op.lq_idx     = in_uop_i.lq_idx;
    in_op.sq_idx     = in_uop_i.sq_idx;
    in_op.dirty_ok   = 1'b0;
  end

  assign inj_taken_o = inj_valid_i && !in_valid_i;

  // Base bypass compare, one cycle ahead: the operation of R in a pipe is that pipe's
  // write-back in the next cycle, when this operation is in X. A load from the scheduler
  // whose rs1 is that destination takes the write-back value as its base (x_byp_q).
  logic [LsuPipes-1:0] in_byp;
  logic [LsuPipes-1:0] x_byp_q;  // the base is the write-back of that pipe in this cycle

  always_comb begin
    for (int unsigned q = 0; q < LsuPipes; q++) begin
      in_byp[q] = (in_op.kind == LK_LOAD) && in_uop_i.rs1_valid &&
                  (byp_r_preg_i[q] == in_uop_i.rs1_preg);
    end
  end

  // An operation named by a kill in the cycle it arrives does not enter.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= (in_valid_i && !killed(in_mask_i)) || (inj_taken_o && !killed(inj_op_i.br_mask));
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      x_op_q <= in_op;
      x_op_q.br_mask <= resolved(in_op.br_mask);
      x_base_q <= in_rs1_i;
      x_byp_q <= in_byp;
      x_imm_q <= sext32(in_uop_i.imm);
      x_data_q <= in_rs2_i;
      x_err_q <= 1'b0;
      x_st_addr_q <= in_st_addr_i;
      x_st_data_q <= in_st_data_i;
    end else if (inj_valid_i) begin
      x_op_q <= inj_op_i;
      x_op_q.br_mask <= resolved(inj_op_i.br_mask);
      x_base_q <= inj_vaddr_i;
      x_byp_q <= '0;
      x_imm_q <= '0;
      x_data_q <= inj_data_i;
      x_err_q <= inj_err_i;
      x_st_addr_q <= 1'b1;
      x_st_data_q <= (inj_op_i.kind != LK_REPLAY_STORE);
    end
  end

  // ---------------------------------------------------------------------------------------
  // X: address, translation, checks, cache request, queue writes
  // ---------------------------------------------------------------------------------------
  xlen_t x_vaddr;
  xlen_t x_base;
  logic x_is_store;
  logic x_is_load;
  logic x_is_result;
  logic x_data_only;  // a store's data part alone: no translation, no checks
  logic x_misaligned;
  logic x_tlb_miss;
  logic x_dirty_wait;
  exc_t x_exc;
  logic x_is_cbo;  // a cache-block operation: rs1 is the address, never misaligned
  logic x_cbo_mgmt;  // clean, flush or inval: translated as a load, faults as a store
  logic x_cbo_ill;  // not allowed at this privilege by menvcfg / senvcfg
  logic x_cbo_fault;  // outside cacheable main memory: no block to operate on
  logic x_in_mem;  // the physical address lies in main memory (cacheable by its attributes)
  lsu_op_t x_op_eff;  // the operation as performed (cbo.inval as a flush where envcfg says)
  logic x_is_pf;  // a prefetch hint: no exception, no wait, no walk

  // Base bypass. A load woken speculatively is selected in S+3 of its producer and reads its
  // registers in S+4, a cycle before the producer's value is written (S+5, when this load is
  // here). The register compare was made at entry (x_byp_q), so the select is one AND with
  // the write-back valid and only a 2:1 mux is added in front of the adder. Whatever the
  // timing, a write-back of the base register in this cycle holds its newest value, so the
  // bypass is never wrong.
  always_comb begin
    x_base = x_base_q;
    for (int unsigned q = 0; q < LsuPipes; q++) begin
      if (x_byp_q[q] && byp_valid_i[q]) begin
        x_base = byp_data_i[q];
      end
    end
  end

  assign x_vaddr     = x_base + x_imm_q;
  assign x_is_result = (x_op_q.kind == LK_RESULT);
  assign x_is_store  = (x_op_q.kind == LK_STORE) || (x_op_q.kind == LK_REPLAY_STORE);
  assign x_is_load   = (x_op_q.kind == LK_LOAD) || (x_op_q.kind == LK_REPLAY_LOAD);
  assign x_data_only = x_is_store && !x_st_addr_q;

  // Cache-block operations (CMO specification): the envcfg check is an illegal instruction
  // before any translation; clean, flush and inval need read or write permission (A only),
  // zero write permission (A and D), and every fault they take is a store fault.
  assign x_is_cbo    = x_is_store && op_is_cbo(x_op_q.op);
  assign x_cbo_mgmt  = x_is_cbo && (x_op_q.op != OP_CBO_ZERO);
  always_comb begin
    unique case (x_op_q.op)
      OP_CBO_CLEAN, OP_CBO_FLUSH: x_cbo_ill = !cbo_ok_i.clean;
      OP_CBO_INVAL:               x_cbo_ill = !cbo_ok_i.inval;
      OP_CBO_ZERO:                x_cbo_ill = !cbo_ok_i.zero;
      default:                    x_cbo_ill = 1'b0;
    endcase
    // A replay (after a DTLB miss) passed the check before (an illegal operation asks for
    // no translation) and may carry cbo.inval already turned into a flush.
    x_cbo_ill = x_cbo_ill && x_is_cbo && (x_op_q.kind == LK_STORE);
  end
  // A page of Svpbmt type NC or IO in main memory is operated on by physical address (its
  // line may be cached through another mapping); the entry is marked uncached so that the
  // cache also makes cbo.zero's zeros reach memory.
  assign x_in_mem = map_cacheable(MemMap, tlb_o.resp_paddr);
  assign x_cbo_fault = x_is_cbo && !x_in_mem;

  always_comb begin
    x_op_eff = x_op_q;
    if ((x_op_q.op == OP_CBO_INVAL) && cbo_ok_i.inval_wb) begin
      x_op_eff.op = OP_CBO_FLUSH;
    end
  end

  // Prefetch hints (CMO specification): a permitted access only, no exception, A and D
  // neither checked nor set. With translation on, a DTLB lookup could start a walk that sets
  // A, so the hint is dropped there (it asks for no translation).
  assign x_is_pf = x_is_load && (x_op_q.op == OP_PREFETCH);

  assign tlb_o.req_valid = x_live && !x_is_result && !x_data_only && !x_cbo_ill &&
                           (!x_is_pf || untranslated_i);
  assign tlb_o.req_vaddr = x_vaddr;
  assign tlb_o.req_store = x_is_store && !x_cbo_mgmt;
  assign tlb_o.req_exec = 1'b0;

  assign x_misaligned = misaligned(x_op_q.size, x_vaddr[2:0]) && !x_is_cbo;
  assign x_tlb_miss      = !x_is_result && !x_data_only && !x_misaligned && !x_cbo_ill &&
                           !x_is_pf && !tlb_o.resp_hit;

  // Precedence as in the privileged specification: misalignment, then page fault, then access
  // fault (the physical-attribute check of the translated address).
  always_comb begin
    x_exc = '0;
    if (!x_is_result && !x_data_only && !x_is_pf) begin
      if (x_cbo_ill) begin
        x_exc.valid = 1'b1;
        x_exc.cause = EXC_ILLEGAL_INSTR;
      end else if (x_misaligned) begin
        x_exc.valid = 1'b1;
        x_exc.cause = x_is_store ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
      end else if (tlb_o.resp_hit && tlb_o.resp_page_fault) begin
        x_exc.valid = 1'b1;
        x_exc.cause = x_is_store ? EXC_STORE_PAGE_FAULT : EXC_LOAD_PAGE_FAULT;
      end else if (tlb_o.resp_hit && tlb_o.resp_access_fault) begin
        x_exc.valid = 1'b1;
        x_exc.cause = x_is_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      end else if (tlb_o.resp_hit && x_cbo_fault) begin
        x_exc.valid = 1'b1;
        x_exc.cause = EXC_STORE_ACCESS;
      end
    end
  end

  // A store that waited for the ROB head (it will commit) may set D; one that did not and
  // whose page has D clear waits for the head (x_dirty_wait).
  assign tlb_o.req_dirty_ok = x_is_store && x_op_q.dirty_ok;
  assign x_dirty_wait = x_tlb_miss && x_is_store && tlb_o.resp_dirty_wait;

  // Load/store triggers: a hit takes priority over the exceptions above (x_exc_trig); the
  // cache request below does not wait for the compare.
  exc_t      x_exc_trig;
  exc_t      x_trig;
  trig_vec_t x_trig_ld;
  logic      x_ld_result;  // a device load's or LR's value from the head: its address matches
                           // are needed by the data compare (its address chains did not fire)

  assign x_ld_result = x_is_result && (x_op_q.op inside {OP_LOAD, OP_LR});

  wh_lsu_trig u_trig (
      .cfg_i      (trig_i),
      .vaddr_i    (x_vaddr),
      .load_i     (x_is_load || x_ld_result),
      .store_i    (x_is_store),
      .op_i       (x_op_q.op),
      .size_i     (x_op_q.size),
      .st_data_i  (x_data_q),
      .st_dpart_i (x_st_data_q),
      .exc_valid_o(x_trig.valid),
      .exc_cause_o(x_trig.cause),
      .ld_match_o (x_trig_ld),
      .st_match_o (x_trig_am_o),
      .st_dmatch_o(x_trig_dm_o)
  );

  // No address trigger matches a cache-block operation (the debug specification leaves
  // them unspecified; the reference model makes the same choice).
  assign x_exc_trig = (x_trig.valid && !x_is_cbo && !x_is_pf) ? x_trig : x_exc;

  // A replay whose refill failed does not ask the cache again: it faults in R. The request
  // does not look at this cycle's kill (the kill compare would sit in front of the DTLB
  // answer and the cache's bank choice): a load killed in X sends it, and dc_o.kill cancels
  // it in T+1 from a register (dc_kill_q).
  // The terms from the stage registers and the address's low bits are formed first, the
  // DTLB's answer (hit, then the faults and attributes of the translated address) last, as a
  // load's exception in x_exc is a misalignment or a fault of that answer.
  logic x_dc_early;  // a load that asks the cache when the DTLB answers a permitted access

  assign x_dc_early = x_valid_q && x_is_load && (x_op_q.op != OP_LR) && !x_err_q &&
                      (x_is_pf ? untranslated_i : !x_misaligned);
  assign dc_o.req_valid = x_dc_early && tlb_o.resp_hit && !tlb_o.resp_page_fault &&
                          !tlb_o.resp_access_fault && tlb_o.resp_cacheable;
  // The page offset (which holds the cache's set index and bank) comes straight from the
  // adder, so the tag-array address does not wait for the DTLB; only the page number does.
  assign dc_o.req_paddr = {
    tlb_o.resp_paddr[PAddrWidth-1:PageOffsetBits], x_vaddr[PageOffsetBits-1:0]
  };

  assign x_lq_we_o = x_live && x_is_load;
  assign x_sq_we_o = x_live && x_is_store && x_st_addr_q;
  assign x_sq_dwe_o = x_live && x_is_store && x_st_data_q;
  // The entry's record keeps dirty_ok from the dirty wait on, for its replays and completion.
  always_comb begin
    x_op_o          = x_op_eff;
    x_op_o.dirty_ok = x_op_q.dirty_ok || x_dirty_wait;
  end
  assign x_vaddr_o = x_vaddr;
  assign x_paddr_o = tlb_o.resp_paddr;
  assign x_tlb_wait_o = x_tlb_miss;
  assign x_tlb_ready_o = tlb_o.refill;
  assign x_dirty_wait_o = x_dirty_wait;
  assign x_exc_o = x_exc_trig.valid;
  assign x_uncached_o = !tlb_o.resp_cacheable;
  assign x_raw_o = x_data_q;
  assign x_mask_o = x_is_cbo ? 8'hFF : byte_mask(x_op_q.size, x_vaddr[2:0]);
  assign ev_tlb_miss_o = x_live && x_tlb_miss && !x_dirty_wait;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= x_live && !x_tlb_miss && !x_data_only;
    end
  end

  // The cache request of a load killed in X is cancelled in T+1: the cache then gives no
  // answer, allocates no MSHR and counts nothing for it. A load killed in W or R is dropped
  // by this pipe alone (its stage is empty when the answer comes).
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      dc_kill_q <= 1'b0;
    end else begin
      dc_kill_q <= dc_o.req_valid && killed(x_op_q.br_mask);
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_valid_q) begin
      w_op_q         <= x_op_q;
      w_op_q.br_mask <= resolved(x_op_q.br_mask);
      w_vaddr_q      <= x_vaddr;
      w_paddr_q      <= tlb_o.resp_paddr;
      w_exc_q        <= x_exc_trig;
      w_uncached_q   <= x_uncached_o;
      w_mask_q       <= x_mask_o;
      w_word_q       <= x_data_q;
      w_err_q        <= x_err_q;
      w_dc_q         <= dc_o.req_valid;
      w_dep_q        <= x_dep_i;
      w_trig_q       <= x_trig_ld;
    end
  end

  // ---------------------------------------------------------------------------------------
  // W: store completion, store-queue search, cache kill
  // ---------------------------------------------------------------------------------------
  logic w_is_store;
  logic w_is_load;

  assign w_is_store = (w_op_q.kind == LK_STORE) || (w_op_q.kind == LK_REPLAY_STORE);
  assign w_is_load  = (w_op_q.kind == LK_LOAD) || (w_op_q.kind == LK_REPLAY_LOAD);

  // A cacheable store completes once its address and data are known; a device store, AMO and
  // SC complete when they are performed at the head (a bus error is then a precise fault),
  // unless they already fault here.
  always_comb begin
    st_complete_o = '0;
    st_complete_o.valid = w_live && w_is_store &&
        (((w_op_q.op == OP_STORE) && !w_uncached_q) || op_is_cbo(w_op_q.op) || w_exc_q.valid);
    st_complete_o.rob_id = w_op_q.rob_id;
    st_complete_o.exc_valid = w_exc_q.valid;
    st_complete_o.exc_cause = w_exc_q.cause;
    st_complete_o.exc_tval = w_vaddr_q;
    st_complete_o.flush_after = w_op_q.dirty_ok && !w_exc_q.valid;
  end

  assign w_search_valid_o = w_live && w_is_load && !w_exc_q.valid;
  assign w_search_paddr_o = w_paddr_q;
  assign w_search_mask_o  = w_mask_q;
  assign w_search_rob_o   = w_op_q.rob_id;
  assign w_search_sq_o    = w_op_q.sq_idx;
  assign w_search_dep_o   = w_dep_q;
  assign w_br_mask_o      = w_op_q.br_mask;
  assign w_store_valid_o  = w_live && w_is_store;
  assign w_store_line_o   = w_live && w_is_store && op_is_cbo(w_op_q.op);
  assign dc_o.kill        = dc_kill_q;
  assign ev_store_o       = w_live && w_is_store;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= w_live && !w_is_store;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_valid_q) begin
      r_op_q         <= w_op_q;
      r_op_q.br_mask <= resolved(w_op_q.br_mask);
      r_vaddr_q      <= w_vaddr_q;
      r_exc_q        <= w_exc_q;
      r_uncached_q   <= w_uncached_q;
      r_word_q       <= w_word_q;
      r_err_q        <= w_err_q;
      r_dc_q         <= w_dc_q;
      r_verdict_q    <= w_verdict_i;
      r_fwd_word_q   <= w_fwd_word_i;
      r_wait_idx_q   <= w_wait_idx_i;
      r_wait_rob_q   <= w_wait_rob_i;
      r_wait_cmt_q   <= w_wait_cmt_i;
      r_trig_q       <= w_trig_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // R: outcome of a load or a result
  // ---------------------------------------------------------------------------------------
  logic              r_value;  // a value is written in WB
  logic              r_fault;  // an exception is reported in WB
  logic              r_bus_err;  // ... an access fault from the bus
  exc_cause_e        r_cause;
  logic       [63:0] r_word;

  always_comb begin
    r_lq_upd_o            = '0;
    r_lq_upd_o.idx        = r_op_q.lq_idx;
    r_lq_upd_o.mshr       = dc_o.resp_mshr;
    r_lq_upd_o.wait_idx   = r_wait_idx_q;
    r_lq_upd_o.wait_rob   = r_wait_rob_q;
    r_lq_upd_o.wait_drain = (r_verdict_q == SQV_DRAIN);
    r_lq_upd_o.wait_data  = (r_verdict_q == SQV_DATA);
    r_lq_upd_o.state      = LQ_DONE;
    r_lq_upd_o.data       = 1'b0;
    r_lq_upd_o.fwd        = 1'b0;
    r_lq_upd_o.bus_err    = 1'b0;
    ev_ss_wait_o          = 1'b0;
    r_value               = 1'b0;
    r_fault               = 1'b0;
    r_bus_err             = 1'b0;
    r_cause               = EXC_LOAD_ACCESS;
    r_word                = dc_o.resp_data;
    ev_stlf_o             = 1'b0;
    r_nack                = 1'b0;
    r_miss                = 1'b0;
    if (r_op_q.kind == LK_RESULT) begin
      r_word = r_word_q;
      r_fault = r_err_q;
      r_bus_err = r_err_q;
      r_value = !r_err_q;
      r_cause = (r_op_q.op == OP_LR || r_op_q.op == OP_LOAD) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end else begin
      r_lq_upd_o.valid = r_live;
      if (r_op_q.op == OP_PREFETCH) begin
        // A hint is done in R whatever the cache said; a miss goes on filling its line
        r_value = 1'b1;
      end else if (r_exc_q.valid) begin
        r_fault = 1'b1;
        r_cause = r_exc_q.cause;
      end else if (r_err_q) begin
        // The refill of the line failed while the load waited for it: a precise access fault
        r_fault   = 1'b1;
        r_bus_err = 1'b1;
      end else if (r_uncached_q || (r_op_q.op == OP_LR)) begin
        r_lq_upd_o.state = LQ_WAIT_HEAD;
      end else if ((r_verdict_q == SQV_ADDR) || (r_verdict_q == SQV_DRAIN) ||
                   (r_verdict_q == SQV_DATA)) begin
        r_lq_upd_o.state = LQ_WAIT_ST;
        ev_ss_wait_o     = r_live && (r_verdict_q == SQV_ADDR);
      end else if (r_verdict_q == SQV_FWD) begin
        // The ordering check compares the forwarding store's age with a later store's only
        // for a store that was in the ROB with the load; a committed store is older than
        // every store in flight, so its value is taken as the cache's would be.
        r_word         = r_fwd_word_q;
        r_value        = 1'b1;
        r_lq_upd_o.fwd = !r_wait_cmt_q;
        ev_stlf_o      = r_live;
      end else if (!r_dc_q || !dc_o.resp_valid) begin
        r_lq_upd_o.state = LQ_RETRY;
        r_nack           = 1'b1;
      end else if (dc_o.resp_err) begin
        r_fault   = 1'b1;
        r_bus_err = 1'b1;
      end else if (dc_o.resp_hit) begin
        r_value = 1'b1;
      end else if (dc_o.resp_miss) begin
        r_miss = 1'b1;
        // A refill of the same MSHR in this cycle was the one the load waits for; when it
        // failed, the replay faults.
        if (dc_o.refill_valid && (dc_o.refill_mshr == dc_o.resp_mshr)) begin
          r_lq_upd_o.state   = LQ_RETRY;
          r_lq_upd_o.bus_err = dc_o.refill_err;
        end else begin
          r_lq_upd_o.state = LQ_WAIT_FILL;
        end
      end else begin
        // Refused by the cache (resp_nack: a bank conflict or a tag write)
        r_lq_upd_o.state = LQ_RETRY;
        r_nack           = 1'b1;
      end
      // A hint obtained no value an ordering check could find stale
      r_lq_upd_o.data = r_value && (r_op_q.op != OP_PREFETCH);
    end
  end

  assign wakeup_o.valid = r_live && r_value && r_op_q.rd_valid;

  // The head result of a store that waited for D (AMO, SC, device store) flushes after it.
  complete_t r_cpl_base;
  always_comb begin
    r_cpl_base             = '0;
    r_cpl_base.flush_after = (r_op_q.kind == LK_RESULT) && r_op_q.dirty_ok && !r_fault;
  end
  assign ev_bus_err_o = r_live && r_bus_err;

  // ---------------------------------------------------------------------------------------
  // Speculative wakeup. A load from the scheduler (not a replay, not LR) broadcasts its tag in
  // X from the stage registers alone, before the DTLB and the cache answer; kills are not
  // looked at, since every consumer of a killed load is younger and killed with it. The pipe
  // is in order and X holds a scheduler operation only in the cycle after register read, so
  // two cycles later R holds that load, or nothing when a DTLB miss, a kill or a flush took it
  // out: the broadcast is confirmed exactly when R produces the value (wakeup_o then fires in
  // the same cycle) and withdrawn otherwise (miss, nack, bank conflict, DTLB miss, waiting
  // store, device load, fault, kill).
  // ---------------------------------------------------------------------------------------
  assign spec_wakeup_o.valid = x_valid_q && (x_op_q.kind == LK_LOAD) &&
                               (x_op_q.op == OP_LOAD) && x_op_q.rd_valid;
  assign spec_wakeup_o.tag = x_op_q.rd_preg;
  assign spec_cancel_o = spec2_q && !(r_live && r_value);

  // Reasons of a withdrawn broadcast: the cache missed, the cache did not answer (bank
  // conflict or nack), or the DTLB missed in X (the load left the pipe). Other reasons (a
  // waiting store, a device load, a fault, a kill) are counted by none of the three.
  assign ev_cancel_miss_o = spec_cancel_o && r_live && r_miss;
  assign ev_cancel_conflict_o = spec_cancel_o && r_live && r_nack;
  assign ev_cancel_tlb_o = spec_cancel_o && spec_tlb2_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      spec1_q     <= 1'b0;
      spec2_q     <= 1'b0;
      spec_tlb1_q <= 1'b0;
      spec_tlb2_q <= 1'b0;
    end else begin
      spec1_q     <= spec_wakeup_o.valid;
      spec2_q     <= spec1_q;
      spec_tlb1_q <= spec_wakeup_o.valid && x_tlb_miss;
      spec_tlb2_q <= spec_tlb1_q;
    end
  end
  assign wakeup_o.tag = r_op_q.rd_preg;
  // Loads completed, device loads and LR (head results) included
  assign ev_load_o      = r_live && (r_value || r_fault) && (r_op_q.op != OP_PREFETCH) &&
                          ((r_op_q.kind != LK_RESULT) || (r_op_q.op == OP_LOAD) ||
                           (r_op_q.op == OP_LR));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= r_live && (r_value || r_fault);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      wb_rd_q            <= r_value && r_op_q.rd_valid;
      wb_preg_q          <= r_op_q.rd_preg;
      wb_data_q          <= load_extend(r_word, r_vaddr_q[2:0], r_op_q.size, r_op_q.mem_signed);
      wb_cpl_q           <= r_cpl_base;
      wb_cpl_q.valid     <= 1'b1;
      wb_cpl_q.rob_id    <= r_op_q.rob_id;
      wb_mask_q          <= resolved(r_op_q.br_mask);
      wb_cpl_q.exc_valid <= r_fault;
      wb_cpl_q.exc_cause <= r_cause;
      wb_cpl_q.exc_tval  <= r_vaddr_q;
      wb_dchk_q          <= r_value && (r_op_q.op inside {OP_LOAD, OP_LR});
      wb_size_q          <= r_op_q.size;
      wb_trig_q          <= r_trig_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // WB
  // ---------------------------------------------------------------------------------------
  assign wb_valid_o = wb_live && wb_rd_q;
  // The base bypass of both address stages takes the write-back without its kill compare,
  // which would otherwise run through the adder into the DTLB and the cache request. A
  // killed load's value reaches only operations younger than it, which the same kill drops.
  assign wb_byp_valid_o = wb_valid_q && wb_rd_q;
  assign wb_preg_o = wb_preg_q;
  assign r_preg_o = r_op_q.rd_preg;
  assign wb_data_o = wb_data_q;

  complete_t wb_cpl;

  always_comb begin
    wb_cpl       = wb_cpl_q;
    wb_cpl.valid = wb_live;
  end

  // Load data triggers: the completion waits a cycle for the compare while one is enabled.
  wh_lsu_ldtrig u_ldtrig (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .kill_mask_i   (kill_mask_i),
      .resolve_mask_i(resolve_mask_i),
      .flush_all_i   (flush_all_i),
      .cfg_i         (trig_i),
      .cpl_i         (wb_cpl),
      .mask_i        (wb_mask_q),
      .value_i       (wb_data_q),
      .size_i        (wb_size_q),
      .check_i       (wb_dchk_q),
      .am_i          (wb_trig_q),
      .cpl_o         (complete_o)
  );

  // The pipe reads only the memory fields of the micro-op; the response stage does not use the
  // store-queue position; a nack is the remaining case of a cache response.
  logic unused_fields;
  assign unused_fields = ^{in_uop_i, r_op_q.sq_idx, dc_o.resp_nack};

endmodule
