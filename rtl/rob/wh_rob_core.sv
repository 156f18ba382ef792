// Reorder buffer storage: RobEntries entries in CommitWidth RAM banks (entry i in bank
// i mod CommitWidth), a done bit and a branch direction bit per entry in flops, and one record
// of the oldest reported exception, refetch request or flush-after request (a store that set
// D: retire it, then flush the younger instructions). A report for an entry already done
// (a refetch request after the load's completion) is taken like the first one. The direction
// bit is the prediction, replaced by the branch unit's direction when the branch is killed
// for a mispredict. The execute-trigger result of each entry (fire, action) is written at
// allocation into flops beside the done bits. Allocation writes up to DecodeWidth entries a
// cycle (one per bank); the banks are read every cycle at the CommitWidth entries from the
// next head, so the head slots are valid one cycle after the read. An entry written in the
// cycle it was read is not forwarded: its slot is not valid for that one cycle (the bank is
// read again), which keeps the RAM data off a multiplexer in front of the commit decision.
// Completion sets done the cycle after the report.
// Kills: br_kill moves the tail to br_rob_id + 1 and drops reports of younger entries;
// flush_i (the commit decision's flush) empties the buffer after this cycle's retirements;
// in the next cycle (flush_gap_i, when the units see the registered flush) branch kills,
// allocations and reports are ignored, as they belong to instructions already discarded.
module wh_rob_core
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned NumComplete = 7,
    localparam int unsigned CntWidth = $clog2(RobEntries + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_i,
    // Allocation
    input  logic       [DecodeWidth-1:0] alloc_valid_i,
    input  rob_alloc_t [DecodeWidth-1:0] alloc_entry_i,
    input  trig_hit_t  [DecodeWidth-1:0] alloc_trig_i,       // execute triggers on the pc
    output logic                         alloc_ready_o,
    output rob_id_t                      tail_id_o,
    // Completion reports
    input  complete_t  [NumComplete-1:0] complete_i,
    // Kills
    input  logic                         br_kill_i,
    input  rob_id_t                      br_rob_id_i,
    input  logic                         br_valid_i,         // the kill's redirect is valid
    input  logic                         br_taken_i,         // ... and the branch was taken
    input  logic                         flush_i,
    input  logic                         flush_gap_i,        // the cycle after flush_i
    // Head slots and retirement
    output logic                         occupied_o,         // the ROB holds an instruction
    output logic       [CommitWidth-1:0] head_valid_o,       // ... in the slot, readable
    output rob_id_t    [CommitWidth-1:0] head_id_o,
    output rob_alloc_t [CommitWidth-1:0] head_entry_o,
    output logic       [CommitWidth-1:0] head_done_o,
    output logic       [CommitWidth-1:0] head_exc_o,
    output exc_cause_e                   head_cause_o,       // slot 0
    output xlen_t                        head_tval_o,        // slot 0
    output logic       [CommitWidth-1:0] head_refetch_o,
    output logic       [CommitWidth-1:0] head_after_o,       // flush after it retires
    output logic       [CommitWidth-1:0] head_taken_o,       // branch direction
    output logic       [CommitWidth-1:0] head_trig_o,        // an execute trigger fires
    output logic                         head_trig_debug_o,  // slot 0: ... with action 1
    input  logic       [            2:0] commit_count_i
);

  localparam int unsigned Banks = CommitWidth;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned BankDepth = RobEntries / Banks;
  localparam int unsigned RowWidth = RobIdxWidth - BankBits;
  localparam int unsigned EntryBits = $bits(rob_alloc_t);

  if ((1 << BankBits) != Banks || (RobEntries % Banks) != 0 || DecodeWidth > Banks ||
      (1 << RowWidth) < BankDepth) begin
    : gen_bank_check
    $error("wh_rob_core: CommitWidth must be a power of two dividing RobEntries, >= DecodeWidth");
  end

  function automatic rob_id_t id_add(rob_id_t id, int unsigned off);
    rob_id_t     r;
    int unsigned sum;
    sum = int'(id.idx) + off;
    r   = id;
    if (sum >= RobEntries) begin
      r.idx  = RobIdxWidth'(sum - RobEntries);
      r.wrap = !id.wrap;
    end else begin
      r.idx = RobIdxWidth'(sum);
    end
    return r;
  endfunction

  // Entries from a to b (b may equal a with the other wrap: full).
  function automatic logic [CntWidth-1:0] id_dist(rob_id_t a, rob_id_t b);
    if (a.wrap == b.wrap) begin
      return CntWidth'(int'(b.idx) - int'(a.idx));
    end
    return CntWidth'(int'(b.idx) + RobEntries - int'(a.idx));
  endfunction

  // Index of the entry off entries after idx.
  function automatic logic [RobIdxWidth-1:0] idx_add(logic [RobIdxWidth-1:0] idx, int unsigned off);
    int unsigned sum;
    sum = int'(idx) + off;
    return (sum >= RobEntries) ? RobIdxWidth'(sum - RobEntries) : RobIdxWidth'(sum);
  endfunction

  // ------------------------------------------------------------------------------------
  // Pointers
  // ------------------------------------------------------------------------------------
  rob_id_t                             head_q;
  rob_id_t                             head_d;
  rob_id_t                             tail_q;
  rob_id_t                             tail_d;
  logic    [             CntWidth-1:0] count_q;
  logic    [             CntWidth-1:0] count_d;
  logic    [$clog2(DecodeWidth+1)-1:0] alloc_count;
  logic                                alloc_en;
  logic                                kill;

  assign kill          = br_kill_i && !flush_gap_i;
  // Entries written in the cycle of flush_i lie beyond the new tail and are overwritten by
  // their next allocation (RAM, done, direction and trigger bits alike), so the commit
  // decision need not reach the write enables.
  assign alloc_en      = !kill && !flush_gap_i;
  assign alloc_ready_o = (count_q <= CntWidth'(RobEntries - DecodeWidth));
  assign tail_id_o     = tail_q;

  always_comb begin
    alloc_count = '0;
    for (int j = 0; j < DecodeWidth; j++) begin
      alloc_count = alloc_count + ($clog2(DecodeWidth + 1))'(alloc_valid_i[j] && alloc_en);
    end
  end

  always_comb begin
    head_d = id_add(head_q, int'(commit_count_i));
    if (flush_i) begin
      tail_d  = head_d;
      count_d = '0;
    end else if (kill) begin
      tail_d  = id_add(br_rob_id_i, 1);
      count_d = id_dist(head_d, tail_d);
    end else begin
      tail_d  = id_add(tail_q, int'(alloc_count));
      count_d = count_q + CntWidth'(alloc_count) - CntWidth'(commit_count_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // Entry banks
  // ------------------------------------------------------------------------------------
  rob_alloc_t [Banks-1:0] bank_rdata;
  logic       [Banks-1:0] fresh_q;

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic                       we;
    logic       [ RowWidth-1:0] waddr;
    rob_alloc_t                 wdata;
    logic       [ RowWidth-1:0] raddr;

    logic       [EntryBits-1:0] ram_rdata;
    logic                       fresh_d;

    // The slot that lands in this bank: slot j goes to bank (tail + j) mod Banks.
    always_comb begin
      we    = 1'b0;
      waddr = '0;
      wdata = alloc_entry_i[0];
      for (int j = 0; j < DecodeWidth; j++) begin
        logic [RobIdxWidth-1:0] idx;
        idx = idx_add(tail_q.idx, j);
        if (alloc_valid_i[j] && alloc_en && (idx[BankBits-1:0] == BankBits'(b))) begin
          we    = 1'b1;
          waddr = idx[RobIdxWidth-1:BankBits];
          wdata = alloc_entry_i[j];
        end
      end
    end

    // Read the entry of this bank among the CommitWidth entries from the next head.
    always_comb begin
      raddr = '0;
      for (int j = 0; j < Banks; j++) begin
        logic [RobIdxWidth-1:0] idx;
        idx = idx_add(head_d.idx, j);
        if (idx[BankBits-1:0] == BankBits'(b)) begin
          raddr = idx[RobIdxWidth-1:BankBits];
        end
      end
      fresh_d = we && (waddr == raddr);
    end

    wh_ram_2p #(
        .Width(EntryBits),
        .Depth(BankDepth)
    ) i_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(raddr),
        .rdata_o(ram_rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

    // The read data of this bank is the entry's old contents (written in the read cycle).
    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        fresh_q[b] <= 1'b0;
      end else begin
        fresh_q[b] <= fresh_d;
      end
    end

    assign bank_rdata[b] = rob_alloc_t'(ram_rdata);
  end

  // ------------------------------------------------------------------------------------
  // Done bits and the oldest exception or refetch request
  // ------------------------------------------------------------------------------------
  logic [ RobEntries-1:0] done_q;
  logic [ RobEntries-1:0] done_d;
  logic [NumComplete-1:0] report_ok;

  // A report counts unless a kill of the same cycle removes its instruction, it comes in the
  // cycle after a flush, or it names no entry in flight (a late report of a killed
  // instruction; the checker flags it). A report in the cycle of flush_i sets the done bit
  // of an entry that is then free, which its next allocation overwrites.
  logic [NumComplete-1:0] report_in_window;
  always_comb begin
    for (int p = 0; p < NumComplete; p++) begin
      report_in_window[p] = !rob_younger(head_q, complete_i[p].rob_id) &&
          rob_younger(tail_q, complete_i[p].rob_id);
      report_ok[p] = complete_i[p].valid && !flush_gap_i && report_in_window[p] &&
                     !(kill && rob_younger(complete_i[p].rob_id, br_rob_id_i));
    end
  end

  always_comb begin
    done_d = done_q;
    for (int p = 0; p < NumComplete; p++) begin
      if (report_ok[p]) begin
        done_d[complete_i[p].rob_id.idx] = 1'b1;
      end
    end
    // Entries without execution (system uops, fetch and decode exceptions) are done at once.
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j] && alloc_en) begin
        done_d[idx_add(tail_q.idx, j)] = alloc_entry_i[j].exc_valid ||
            (alloc_entry_i[j].fu == FU_SYS);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      done_q <= '0;
    end else begin
      done_q <= done_d;
    end
  end

  // Branch direction: the prediction at allocation, the branch unit's direction on a kill.
  logic [RobEntries-1:0] taken_q;
  logic [RobEntries-1:0] taken_d;

  always_comb begin
    taken_d = taken_q;
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j] && alloc_en) begin
        taken_d[idx_add(tail_q.idx, j)] = alloc_entry_i[j].br_taken;
      end
    end
    if (kill && br_valid_i) begin
      taken_d[br_rob_id_i.idx] = br_taken_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_d;
    end
  end

  // Execute triggers: written at allocation, read at the head.
  logic [RobEntries-1:0] trig_q;
  logic [RobEntries-1:0] trig_d;
  logic [RobEntries-1:0] trig_debug_q;
  logic [RobEntries-1:0] trig_debug_d;

  always_comb begin
    trig_d       = trig_q;
    trig_debug_d = trig_debug_q;
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j] && alloc_en) begin
        trig_d[idx_add(tail_q.idx, j)]       = alloc_trig_i[j].fire;
        trig_debug_d[idx_add(tail_q.idx, j)] = alloc_trig_i[j].debug;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      trig_q       <= '0;
      trig_debug_q <= '0;
    end else begin
      trig_q       <= trig_d;
      trig_debug_q <= trig_debug_d;
    end
  end

  logic       rec_valid_q;
  logic       rec_valid_d;
  rob_id_t    rec_id_q;
  rob_id_t    rec_id_d;
  exc_cause_e rec_cause_q;
  exc_cause_e rec_cause_d;
  xlen_t      rec_tval_q;
  xlen_t      rec_tval_d;
  logic       rec_refetch_q;
  logic       rec_refetch_d;
  logic       rec_after_q;  // the refetch request is a flush after the entry
  logic       rec_after_d;

  // Keep the oldest request: the recorded one unless killed or retired (a report in the cycle
  // its entry retired), replaced by an older report.
  always_comb begin
    rec_valid_d = rec_valid_q && !(kill && rob_younger(rec_id_q, br_rob_id_i)) &&
        !rob_younger(head_q, rec_id_q);
    rec_id_d = rec_id_q;
    rec_cause_d = rec_cause_q;
    rec_tval_d = rec_tval_q;
    rec_refetch_d = rec_refetch_q;
    rec_after_d = rec_after_q;
    for (int p = 0; p < NumComplete; p++) begin
      if (report_ok[p] &&
          (complete_i[p].exc_valid || complete_i[p].refetch || complete_i[p].flush_after) &&
          (!rec_valid_d || rob_younger(
              rec_id_d, complete_i[p].rob_id
          ))) begin
        rec_valid_d   = 1'b1;
        rec_id_d      = complete_i[p].rob_id;
        rec_cause_d   = complete_i[p].exc_cause;
        rec_tval_d    = complete_i[p].exc_tval;
        rec_refetch_d = !complete_i[p].exc_valid;
        rec_after_d   = !complete_i[p].exc_valid && !complete_i[p].refetch;
      end
    end
    if (flush_i) begin
      rec_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_d) begin
      rec_id_q      <= rec_id_d;
      rec_cause_q   <= rec_cause_d;
      rec_tval_q    <= rec_tval_d;
      rec_refetch_q <= rec_refetch_d;
      rec_after_q   <= rec_after_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // Head slots
  // ------------------------------------------------------------------------------------
  logic occupied_q;
  logic head_trig_q;

  assign head_cause_o = head_entry_o[0].exc_valid ? head_entry_o[0].exc_cause : rec_cause_q;
  assign head_tval_o  = rec_tval_q;

  always_comb begin
    for (int j = 0; j < CommitWidth; j++) begin
      rob_id_t id;
      logic    rec_hit;
      id                = id_add(head_q, j);
      rec_hit           = rec_valid_q && (rec_id_q == id);
      head_id_o[j]      = id;
      head_valid_o[j]   = (CntWidth'(j) < count_q) && !fresh_q[id.idx[BankBits-1:0]];
      head_entry_o[j]   = bank_rdata[id.idx[BankBits-1:0]];
      head_done_o[j]    = done_q[id.idx];
      head_exc_o[j]     = head_entry_o[j].exc_valid || (rec_hit && !rec_refetch_q);
      head_refetch_o[j] = rec_hit && rec_refetch_q && !rec_after_q && !head_entry_o[j].exc_valid;
      head_after_o[j]   = rec_hit && rec_refetch_q && rec_after_q && !head_entry_o[j].exc_valid;
      head_taken_o[j]   = taken_q[id.idx];
      head_trig_o[j]    = (j == 0) ? head_trig_q : trig_q[id.idx];
    end
    head_trig_debug_o = trig_debug_q[head_q.idx];
  end

  // The occupancy and the trigger mark of slot 0 are registered from the next state, so that
  // commit_o.head_valid, which the units compare with their head operations, comes from
  // flops (the same values as count_q != 0 and trig_q at head_q).
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      occupied_q  <= 1'b0;
      head_trig_q <= 1'b0;
    end else begin
      occupied_q  <= (count_d != '0);
      head_trig_q <= trig_d[head_d.idx];
    end
  end

  assign occupied_o = occupied_q;

endmodule
