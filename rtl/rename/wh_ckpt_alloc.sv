// Allocation of rename checkpoints and the branch mask of the live ones. Keeps a busy bit per
// checkpoint and, per checkpoint, the branch mask of its owner (the checkpoints of the older
// branches it was renamed behind). Offers the lowest DecodeWidth free checkpoints
// (alloc_idx_o[k] is the k-th, valid when free_count_o > k); alloc_i[k] takes the k-th with
// its owner's mask alloc_mask_i[k]. live_mask_o is the set of checkpoints owned by unresolved
// branches, with this cycle's resolve_mask already cleared: every operation renamed in this
// cycle is younger than all of them.
// Release, at the end of the cycle of the broadcast: a checkpoint whose bit is in
// resolve_mask_i; on kill_i one whose bit or whose owner's mask shares a bit with kill_mask_i
// (the mispredicted branch itself and every younger branch; one AND-OR per checkpoint, no ROB
// identifier compare); every checkpoint on flush_i. A released checkpoint is offered again
// from the next cycle. Owner masks drop the bits of resolve_mask_i so that a reused number
// never aliases an older owner. Latency: outputs combinational from state and the broadcast.
module wh_ckpt_alloc
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_i,
    // Allocation
    output ckpt_t    [DecodeWidth-1:0] alloc_idx_o,
    output logic     [    CkptWidth:0] free_count_o,
    input  logic     [DecodeWidth-1:0] alloc_i,
    input  br_mask_t [DecodeWidth-1:0] alloc_mask_i,
    output br_mask_t                   live_mask_o,
    // Release
    input  br_mask_t                   resolve_mask_i,
    input  logic                       kill_i,
    input  br_mask_t                   kill_mask_i,
    input  logic                       flush_i
);

  if ((1 << CkptWidth) != BranchCkpts) begin : gen_ckpt_check
    $error("wh_ckpt_alloc: BranchCkpts must be a power of two");
  end

  br_mask_t busy_q;
  br_mask_t busy_d;
  br_mask_t killed;
  // Owner masks are control state of the kill decision, kept per checkpoint (unpacked).
  br_mask_t owner_mask_q[BranchCkpts];
  br_mask_t owner_mask_d[BranchCkpts];

  assign live_mask_o = br_mask_resolve(busy_q, resolve_mask_i);

  // Lowest free checkpoints, one after another.
  always_comb begin
    br_mask_t avail;
    avail = ~busy_q;
    for (int k = 0; k < DecodeWidth; k++) begin
      alloc_idx_o[k] = '0;
      for (int c = BranchCkpts - 1; c >= 0; c--) begin
        if (avail[c]) begin
          alloc_idx_o[k] = ckpt_t'(c);
        end
      end
      avail[alloc_idx_o[k]] = 1'b0;
    end
  end

  always_comb begin
    free_count_o = '0;
    for (int c = 0; c < BranchCkpts; c++) begin
      free_count_o = free_count_o + (CkptWidth + 1)'(!busy_q[c]);
    end
  end

  // Checkpoints a kill frees: the killing branches' own and those of younger branches.
  always_comb begin
    for (int c = 0; c < BranchCkpts; c++) begin
      killed[c] = kill_i && (kill_mask_i[c] || br_mask_killed(owner_mask_q[c], kill_mask_i));
    end
  end

  always_comb begin
    busy_d = busy_q & ~resolve_mask_i & ~killed;
    for (int k = 0; k < DecodeWidth; k++) begin
      if (alloc_i[k]) begin
        busy_d[alloc_idx_o[k]] = 1'b1;
      end
    end
    if (flush_i) begin
      busy_d = '0;
    end
  end

  always_comb begin
    for (int c = 0; c < BranchCkpts; c++) begin
      owner_mask_d[c] = br_mask_resolve(owner_mask_q[c], resolve_mask_i);
      for (int k = 0; k < DecodeWidth; k++) begin
        if (alloc_i[k] && (alloc_idx_o[k] == ckpt_t'(c))) begin
          owner_mask_d[c] = alloc_mask_i[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      busy_q <= '0;
      for (int c = 0; c < BranchCkpts; c++) begin
        owner_mask_q[c] <= '0;
      end
    end else begin
      busy_q <= busy_d;
      for (int c = 0; c < BranchCkpts; c++) begin
        owner_mask_q[c] <= owner_mask_d[c];
      end
    end
  end

endmodule
