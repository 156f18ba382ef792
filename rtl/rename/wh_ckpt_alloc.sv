// Allocation of rename checkpoints. Keeps a busy bit and the owning branch's ROB identifier
// per checkpoint. Offers the lowest DecodeWidth free checkpoints (alloc_idx_o[k] is the k-th,
// valid when free_count_o > k); alloc_i[k] takes the k-th. A checkpoint is released when its
// branch retires (release_i), when a branch kill removes its branch (owner younger than
// kill_rob_id_i), or by flush_i (all). The killing branch keeps its own checkpoint until it
// retires. Latency: outputs combinational from state; updates take effect next cycle.
module wh_ckpt_alloc
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_i,
    // Allocation
    output ckpt_t   [DecodeWidth-1:0] alloc_idx_o,
    output logic    [    CkptWidth:0] free_count_o,
    input  logic    [DecodeWidth-1:0] alloc_i,
    input  rob_id_t [DecodeWidth-1:0] alloc_rob_id_i,
    // Release
    input  logic    [CommitWidth-1:0] release_i,
    input  ckpt_t   [CommitWidth-1:0] release_idx_i,
    input  logic                      kill_i,
    input  rob_id_t                   kill_rob_id_i,
    input  logic                      flush_i
);

  if ((1 << CkptWidth) != BranchCkpts) begin : gen_ckpt_check
    $error("wh_ckpt_alloc: BranchCkpts must be a power of two");
  end

  logic [BranchCkpts-1:0]    busy_q;
  logic [BranchCkpts-1:0]    busy_d;
  rob_id_t [BranchCkpts-1:0] owner_q;

  // Lowest free checkpoints, one after another.
  always_comb begin
    logic [BranchCkpts-1:0] avail;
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

  always_comb begin
    busy_d = busy_q;
    for (int k = 0; k < CommitWidth; k++) begin
      if (release_i[k]) begin
        busy_d[release_idx_i[k]] = 1'b0;
      end
    end
    if (kill_i) begin
      for (int c = 0; c < BranchCkpts; c++) begin
        if (rob_younger(owner_q[c], kill_rob_id_i)) begin
          busy_d[c] = 1'b0;
        end
      end
    end
    for (int k = 0; k < DecodeWidth; k++) begin
      if (alloc_i[k]) begin
        busy_d[alloc_idx_o[k]] = 1'b1;
      end
    end
    if (flush_i) begin
      busy_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DecodeWidth; k++) begin
      if (alloc_i[k]) begin
        owner_q[alloc_idx_o[k]] <= alloc_rob_id_i[k];
      end
    end
  end

endmodule
