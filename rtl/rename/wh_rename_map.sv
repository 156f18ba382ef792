// Register map tables of rename: the speculative map (read by the group being renamed), the
// committed map (architectural state after the last retirement) and BranchCkpts checkpoints
// of the speculative map plus the free-list head, all in flops.
// Writes: spec_we_i slots in program order (a later slot wins for the same register); a
// checkpoint written in slot j holds the map after slot j's own write. Recovery: flush_i
// loads the committed map including this cycle's commits; restore_i (branch kill) loads
// checkpoint restore_ckpt_i. Both take effect at the end of the cycle, so the map is restored
// in one cycle. Architectural register r maps to physical register r at reset.
module wh_rename_map
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned HeadWidth = 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_i,
    // Speculative map read and write
    output preg_t [           31:0]                spec_map_o,
    input  logic  [DecodeWidth-1:0]                spec_we_i,
    input  areg_t [DecodeWidth-1:0]                spec_areg_i,
    input  preg_t [DecodeWidth-1:0]                spec_preg_i,
    // Checkpoint writes, one per slot
    input  logic  [DecodeWidth-1:0]                ckpt_we_i,
    input  ckpt_t [DecodeWidth-1:0]                ckpt_idx_i,
    input  logic  [DecodeWidth-1:0][HeadWidth-1:0] ckpt_head_i,
    // Recovery
    input  logic                                   restore_i,
    input  ckpt_t                                  restore_ckpt_i,
    output logic  [  HeadWidth-1:0]                restore_head_o,
    input  logic                                   flush_i,
    // Committed map
    input  logic  [CommitWidth-1:0]                commit_we_i,
    input  areg_t [CommitWidth-1:0]                commit_areg_i,
    input  preg_t [CommitWidth-1:0]                commit_preg_i
);

  preg_t [           31:0]       spec_q;
  preg_t [           31:0]       spec_d;
  preg_t [           31:0]       committed_q;
  preg_t [           31:0]       committed_d;
  // Map after each slot's own write, for the checkpoint of that slot.
  preg_t [DecodeWidth-1:0][31:0] slot_map;

  // Checkpoints, unpacked: a simulator keeps one element per checkpoint, not one wide vector.
  preg_t [           31:0]       ckpt_map_q  [BranchCkpts];
  logic  [  HeadWidth-1:0]       ckpt_head_q [BranchCkpts];

  assign spec_map_o     = spec_q;
  assign restore_head_o = ckpt_head_q[restore_ckpt_i];

  always_comb begin
    preg_t [31:0] m;
    m = spec_q;
    for (int j = 0; j < DecodeWidth; j++) begin
      if (spec_we_i[j]) begin
        m[spec_areg_i[j]] = spec_preg_i[j];
      end
      slot_map[j] = m;
    end
  end

  always_comb begin
    committed_d = committed_q;
    for (int k = 0; k < CommitWidth; k++) begin
      if (commit_we_i[k]) begin
        committed_d[commit_areg_i[k]] = commit_preg_i[k];
      end
    end
  end

  always_comb begin
    if (flush_i) begin
      spec_d = committed_d;
    end else if (restore_i) begin
      spec_d = ckpt_map_q[restore_ckpt_i];
    end else begin
      spec_d = slot_map[DecodeWidth-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int r = 0; r < 32; r++) begin
        spec_q[r]      <= preg_t'(r);
        committed_q[r] <= preg_t'(r);
      end
    end else begin
      spec_q      <= spec_d;
      committed_q <= committed_d;
    end
  end

  // Checkpoint storage is datapath: written with an enable, never reset; a checkpoint is read
  // only after it was allocated and written.
  for (genvar c = 0; c < BranchCkpts; c++) begin : gen_ckpt
    logic                  we;
    preg_t [         31:0] wmap;
    logic  [HeadWidth-1:0] whead;
    always_comb begin
      we    = 1'b0;
      wmap  = slot_map[0];
      whead = ckpt_head_i[0];
      for (int j = 0; j < DecodeWidth; j++) begin
        if (ckpt_we_i[j] && (ckpt_idx_i[j] == ckpt_t'(c))) begin
          we    = 1'b1;
          wmap  = slot_map[j];
          whead = ckpt_head_i[j];
        end
      end
    end
    always_ff @(posedge clk_i) begin
      if (we) begin
        ckpt_map_q[c]  <= wmap;
        ckpt_head_q[c] <= whead;
      end
    end
  end

endmodule
