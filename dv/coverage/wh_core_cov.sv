// Cover points of the corner cases of the specification, bound into wh_core
// (wh_core_cov_bind.sv). It watches rename's dispatch to the issue queue (which pairs formed,
// by head and tail PC; which entries wait on a load), the issue of pairs, the merged
// performance events, the branch kill, the page walkers' D-cache port and the commit trace.
// Each point is a one-cycle event: a `cover property` (read with verilator_coverage) and a
// count printed as `COVER <name> <count>` at the end of the run; the counts are also kept in
// wh_dv_pkg::core_cover, where the test checks the points a corner program requires. What
// each point can and cannot observe is in the test plan. No latency; no handshakes (inputs
// only).
module wh_core_cov
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_i,
    // Rename to issue queue
    input logic         [DecodeWidth-1:0]       dispatch_valid_i,
    input iq_dispatch_t [DecodeWidth-1:0]       dispatch_entry_i,
    input logic                                 dispatch_ready_i,
    // Issue of the ALU lanes (ports 0 and 1)
    input logic         [ IssuePorts-1:0]       issue_valid_i,
    input exec_uop_t    [ IssuePorts-1:0]       issue_uop_i,
    input logic         [            1:0]       issue_is_pair_i,
    // Performance events, merged
    input perf_inc_t                            perf_inc_i,
    // Branch kill from the branch unit
    input logic                                 br_kill_i,
    input rob_id_t                              br_rob_id_i,
    // Page walkers' D-cache load port
    input logic                                 ptw_req_i,
    input logic                                 ptw_resp_valid_i,
    // Commit trace
    input logic                                 trace_valid_i,
    input logic                                 trace_trap_i,
    input logic                                 trace_interrupt_i,
    input logic         [            4:0]       trace_cause_i,
    input logic         [           63:0]       trace_trap_pc_i,
    input logic         [CommitWidth-1:0]       trace_slot_valid_i,
    input logic         [CommitWidth-1:0][63:0] trace_slot_pc_i,
    input logic         [CommitWidth-1:0][31:0] trace_slot_instr_i,
    input logic                                 trace_mem_valid_i,
    input logic         [           63:0]       trace_mem_addr_i
);

  // A walk counts as in progress until this many cycles after its last D-cache request or
  // response (the walker's levels follow each other with short gaps).
  localparam longint unsigned WalkHoldCycles = 16;
  // A pair issued on a load's wakeup counts as exposed to that load's replay this long.
  localparam longint unsigned ReplayWindow = 4;
  // A load's destination tag counts as in flight this long after its dispatch.
  localparam longint unsigned LoadWindow = 256;
  localparam bit [31:0] SfenceMask = 32'hFE00_7FFF;
  localparam bit [31:0] SfenceMatch = 32'h1200_0073;
  localparam bit [31:0] FenceiMask = 32'h0000_707F;
  localparam bit [31:0] FenceiMatch = 32'h0000_100F;
  // Debug-mode entries on the trace: interrupt set, cause 16 + dcsr.cause.
  localparam logic [4:0] TraceDebugEbreak = 5'd17;
  localparam logic [4:0] TraceDebugTrigger = 5'd18;
  localparam logic [4:0] TraceDebugHalt = 5'd19;
  localparam logic [4:0] TraceDebugStep = 5'd20;
  localparam logic [4:0] TraceDebugResetHalt = 5'd21;
  localparam logic [4:0] ExcBreakpoint = 5'd3;
  // The bus-error local interrupt.
  localparam logic [4:0] TraceBusErrorIrq = 5'd24;

  typedef enum int {
    CovPairAlu,
    CovPairBranch,
    CovPairStore,
    CovRefCycle,
    CovRefLastArr,
    CovRefSplit,
    CovReplayPairHead,
    CovPageFaultPairTail,
    CovIrqPairSplit,
    CovOrderViolationWalk,
    CovSfenceWalk,
    CovFenceiStaleMop,
    CovDebugEbreak,
    CovDebugHalt,
    CovDebugStep,
    CovDebugHaltPairSplit,
    CovDebugTrigger,
    CovDebugResetHalt,
    CovDebugStepPairSplit,
    CovDebugTriggerPairTail,
    CovOrderViolation,
    CovStoreSetWait,
    CovBusError,
    CovBusErrorIrq,
    CovCsrInFlight,
    CovIrqAtCsr,
    CovCsrAfterMispredict,
    CovJalKill,
    CovCount
  } cov_e;

  longint unsigned cycle;
  longint unsigned counts[CovCount];
  logic [CovCount-1:0] hit;
  // Pairs formed since the last fence.i: head PC of each tail PC; PCs in a pair.
  bit [63:0] head_of_tail[bit [63:0]];
  bit paired_pc[bit [63:0]];
  // Destination tags of loads in flight, with their dispatch cycle.
  longint unsigned load_tag_cycle[int];
  longint unsigned last_walk_cycle;
  longint unsigned last_load_pair_issue;
  bit load_pair_issued;
  bit [63:0] prev_pc;
  bit prev_valid;
  bit stale_mop;
  // PCs of CSR accesses dispatched; a mispredict seen and no dispatch since.
  bit csr_pc[bit [63:0]];
  bit after_mispredict;
  // ROB entries whose latest dispatch was a JAL (a branch kill names the entry that killed).
  bit jal_rob[int];

  function automatic bit walk_busy();
    return last_walk_cycle != 0 && cycle - last_walk_cycle <= WalkHoldCycles;
  endfunction

  function automatic bit load_tag_live(preg_t tag);
    return load_tag_cycle.exists(int'(tag)) && cycle - load_tag_cycle[int'(tag)] <= LoadWindow;
  endfunction

  // Dispatch: pairs by tail kind, load destinations, CSR accesses (behind an older
  // instruction of the same group, so into a non-empty ROB; first after a mispredict).
  task automatic watch_dispatch(ref logic [CovCount-1:0] h);
    bit any;
    any = 1'b0;
    for (int i = 0; i < DecodeWidth; i++) begin
      if (dispatch_valid_i[i] && dispatch_ready_i) begin
        iq_dispatch_t e = dispatch_entry_i[i];
        any = 1'b1;
        jal_rob[int'(e.head.rob_id)] = e.head.op == OP_JAL;
        if (e.is_pair) jal_rob[int'(e.tail.rob_id)] = e.tail.op == OP_JAL;
        if (!e.is_pair && e.head.fu == FU_CSR) begin
          csr_pc[e.head.pc] = 1'b1;
          if (i > 0) h[CovCsrInFlight] = 1'b1;
          if (after_mispredict) h[CovCsrAfterMispredict] = 1'b1;
        end
        if (e.is_pair) begin
          head_of_tail[e.tail.pc] = e.head.pc;
          paired_pc[e.head.pc] = 1'b1;
          paired_pc[e.tail.pc] = 1'b1;
          if (e.tail.fu == FU_BRU) h[CovPairBranch] = 1'b1;
          else if (e.tail.fu == FU_ST) h[CovPairStore] = 1'b1;
          else h[CovPairAlu] = 1'b1;
        end else if (e.head.fu == FU_LD && e.dst_valid) begin
          load_tag_cycle[int'(e.dst_tag)] = cycle;
        end
      end
    end
    if (any) after_mispredict = 1'b0;
  endtask

  // Trace: traps on a pair's tail right after its head retired; fences.
  task automatic watch_trace(ref logic [CovCount-1:0] h);
    for (int i = 0; i < CommitWidth; i++) begin
      if (trace_slot_valid_i[i]) begin
        bit [31:0] ins = trace_slot_instr_i[i];
        if ((ins & SfenceMask) == SfenceMatch && walk_busy()) h[CovSfenceWalk] = 1'b1;
        if ((ins & FenceiMask) == FenceiMatch) begin
          if (stale_mop) h[CovFenceiStaleMop] = 1'b1;
          stale_mop = 1'b0;
          head_of_tail.delete();
          paired_pc.delete();
        end
        prev_pc = trace_slot_pc_i[i];
        prev_valid = 1'b1;
      end
    end
    // A store over an instruction that was part of a pair makes its MOP pointer stale.
    if (trace_mem_valid_i) begin
      for (int k = -2; k <= 6; k += 2) begin
        if (paired_pc.exists(trace_mem_addr_i + 64'(k))) stale_mop = 1'b1;
      end
    end
    if (trace_trap_i) begin
      bit after_head = prev_valid && head_of_tail.exists(
          trace_trap_pc_i
      ) && head_of_tail[trace_trap_pc_i] == prev_pc;
      if (after_head && trace_interrupt_i && trace_cause_i < 5'd16) h[CovIrqPairSplit] = 1'b1;
      if (trace_interrupt_i && trace_cause_i < 5'd16 && csr_pc.exists(trace_trap_pc_i)) begin
        h[CovIrqAtCsr] = 1'b1;
      end
      if (after_head && trace_interrupt_i && trace_cause_i == TraceDebugHalt) begin
        h[CovDebugHaltPairSplit] = 1'b1;
      end
      // A single step that ended between a pair's head and tail; a trigger (debug entry or
      // breakpoint exception) on a pair's tail after its head retired.
      if (after_head && trace_interrupt_i && trace_cause_i == TraceDebugStep) begin
        h[CovDebugStepPairSplit] = 1'b1;
      end
      if (after_head && ((trace_interrupt_i && trace_cause_i == TraceDebugTrigger) ||
                         (!trace_interrupt_i && trace_cause_i == ExcBreakpoint))) begin
        h[CovDebugTriggerPairTail] = 1'b1;
      end
      if (trace_interrupt_i) begin
        if (trace_cause_i == TraceDebugTrigger) h[CovDebugTrigger] = 1'b1;
        if (trace_cause_i == TraceDebugResetHalt) h[CovDebugResetHalt] = 1'b1;
        if (trace_cause_i == TraceDebugEbreak) h[CovDebugEbreak] = 1'b1;
        if (trace_cause_i == TraceDebugHalt) h[CovDebugHalt] = 1'b1;
        if (trace_cause_i == TraceDebugStep) h[CovDebugStep] = 1'b1;
        if (trace_cause_i == TraceBusErrorIrq) h[CovBusErrorIrq] = 1'b1;
      end
      if (after_head && !trace_interrupt_i && trace_cause_i inside {5'd12, 5'd13, 5'd15}) begin
        h[CovPageFaultPairTail] = 1'b1;
      end
      prev_valid = 1'b0;
    end
  endtask

  // Bench monitor state: blocking updates, read back in the same cycle.
  always @(posedge clk_i) begin
    logic [CovCount-1:0] h;
    h = '0;
    if (rst_i) begin
      cycle = 0;
    end else begin
      cycle++;
      if (ptw_req_i || ptw_resp_valid_i) last_walk_cycle = cycle;
      watch_dispatch(h);
      if (perf_inc_i[EV_BR_MISPREDICT] != 0) after_mispredict = 1'b1;
      // A JAL corrected in execute: its kill (a JAL decode redirected never kills).
      if (br_kill_i && jal_rob.exists(int'(br_rob_id_i)) && jal_rob[int'(br_rob_id_i)]) begin
        h[CovJalKill] = 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (issue_valid_i[p] && issue_is_pair_i[p] && ((issue_uop_i[p].rs1_valid && load_tag_live(
                issue_uop_i[p].rs1_preg
            )) || (issue_uop_i[p].rs2_valid && load_tag_live(
                issue_uop_i[p].rs2_preg
            )))) begin
          load_pair_issued = 1'b1;
          last_load_pair_issue = cycle;
        end
      end
      if (perf_inc_i[EV_SCHED_REPLAY] != 0 && load_pair_issued &&
          cycle - last_load_pair_issue <= ReplayWindow) begin
        h[CovReplayPairHead] = 1'b1;
      end
      if (perf_inc_i[EV_MOP_REF_CYCLE] != 0) h[CovRefCycle] = 1'b1;
      if (perf_inc_i[EV_MOP_REF_LASTARR] != 0) h[CovRefLastArr] = 1'b1;
      if (perf_inc_i[EV_MOP_REF_SPLIT] != 0) h[CovRefSplit] = 1'b1;
      if (perf_inc_i[EV_ORDER_VIOLATION] != 0 && walk_busy()) h[CovOrderViolationWalk] = 1'b1;
      // Memory-ordering and bus-error events, a cycle with any count each.
      if (perf_inc_i[EV_ORDER_VIOLATION] != 0) h[CovOrderViolation] = 1'b1;
      if (perf_inc_i[EV_STORESET_WAIT] != 0) h[CovStoreSetWait] = 1'b1;
      if (perf_inc_i[EV_BUS_ERROR] != 0) h[CovBusError] = 1'b1;
      if (trace_valid_i) watch_trace(h);
      for (int c = 0; c < CovCount; c++) begin
        if (h[c]) begin
          counts[c]++;
          wh_dv_pkg::core_cover[cov_name(c)] = counts[c];
        end
      end
    end
    hit = h;
  end

  function automatic string cov_name(int c);
    cov_e e = cov_e'(c);
    return e.name();
  endfunction

  initial begin
    for (int c = 0; c < CovCount; c++) wh_dv_pkg::core_cover[cov_name(c)] = 0;
  end

  cover property (@(posedge clk_i) hit[CovPairAlu]);
  cover property (@(posedge clk_i) hit[CovPairBranch]);
  cover property (@(posedge clk_i) hit[CovPairStore]);
  cover property (@(posedge clk_i) hit[CovRefCycle]);
  cover property (@(posedge clk_i) hit[CovRefLastArr]);
  cover property (@(posedge clk_i) hit[CovRefSplit]);
  cover property (@(posedge clk_i) hit[CovReplayPairHead]);
  cover property (@(posedge clk_i) hit[CovPageFaultPairTail]);
  cover property (@(posedge clk_i) hit[CovIrqPairSplit]);
  cover property (@(posedge clk_i) hit[CovOrderViolationWalk]);
  cover property (@(posedge clk_i) hit[CovSfenceWalk]);
  cover property (@(posedge clk_i) hit[CovFenceiStaleMop]);
  cover property (@(posedge clk_i) hit[CovDebugEbreak]);
  cover property (@(posedge clk_i) hit[CovDebugHalt]);
  cover property (@(posedge clk_i) hit[CovDebugStep]);
  cover property (@(posedge clk_i) hit[CovDebugHaltPairSplit]);
  cover property (@(posedge clk_i) hit[CovDebugTrigger]);
  cover property (@(posedge clk_i) hit[CovDebugResetHalt]);
  cover property (@(posedge clk_i) hit[CovDebugStepPairSplit]);
  cover property (@(posedge clk_i) hit[CovDebugTriggerPairTail]);
  cover property (@(posedge clk_i) hit[CovOrderViolation]);
  cover property (@(posedge clk_i) hit[CovStoreSetWait]);
  cover property (@(posedge clk_i) hit[CovBusError]);
  cover property (@(posedge clk_i) hit[CovBusErrorIrq]);
  cover property (@(posedge clk_i) hit[CovCsrInFlight]);
  cover property (@(posedge clk_i) hit[CovIrqAtCsr]);
  cover property (@(posedge clk_i) hit[CovCsrAfterMispredict]);
  cover property (@(posedge clk_i) hit[CovJalKill]);

  final begin
    cov_e e;
    for (int c = 0; c < CovCount; c++) begin
      e = cov_e'(c);
      $display("COVER %s %0d", e.name(), counts[c]);
    end
  end

endmodule
