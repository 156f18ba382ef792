// Mispredict arbitration: picks the oldest mispredicted branch among the resolutions of one
// cycle and the one resolution that trains the predictor, and registers both.
// Latency: resolutions in cycle C drive br_kill, the redirect and the predictor update in
// C+1. Resolutions must already exclude branches killed in C.
// Handshakes: none. A resolution cycle with flush_all_i is dropped, and the redirect and
// update outputs are suppressed in a cycle with flush_all_i (commit's redirect wins).
// The update carries the oldest mispredict when there is one, otherwise the first correctly
// predicted resolution in port order.
module wh_branch_arb
  import wh_pkg::*;
  import wh_exec_pkg::*;
#(
    parameter int unsigned NumRes = 3
) (
    input  logic                  clk_i,
    input  logic                  rst_i,
    input  logic                  flush_all_i,
    // Resolutions of this cycle, in priority order for training
    input  br_res_t  [NumRes-1:0] res_i,
    // Kill of younger operations
    output logic                  br_kill_o,
    output rob_id_t               br_rob_id_o,
    output ckpt_t                 br_ckpt_o,
    // Fetch redirect
    output logic                  redirect_valid_o,
    output xlen_t                 redirect_pc_o,
    output ftq_idx_t              redirect_ftq_idx_o,
    output logic                  redirect_taken_o,
    output br_kind_e              redirect_kind_o,
    // Predictor update
    output logic                  update_valid_o,
    output xlen_t                 update_pc_o,
    output ftq_idx_t              update_ftq_idx_o,
    output br_kind_e              update_kind_o,
    output logic                  update_taken_o,
    output xlen_t                 update_target_o,
    output logic                  update_mispredict_o,
    // Performance events: resolutions and mispredicts of the previous cycle
    output logic     [       1:0] resolved_count_o,
    output logic                  mispredict_o
);

  if (NumRes == 0 || NumRes > 3) begin : gen_param_check
    $error("wh_branch_arb: NumRes must be 1 to 3 (resolved_count_o is two bits)");
  end

  logic    [NumRes-1:0] mispredict;
  logic    [NumRes-1:0] oldest;
  logic    [NumRes-1:0] first_resolved;
  logic                 any_mispredict;
  logic                 any_resolved;
  br_res_t              oldest_res;
  br_res_t              first_res;
  logic    [       1:0] resolved_count;

  always_comb begin
    for (int unsigned i = 0; i < NumRes; i++) begin
      mispredict[i] = res_i[i].valid && res_i[i].mispredict;
    end
  end

  // A mispredict is the oldest when no other mispredict of the cycle is older than it.
  always_comb begin
    for (int unsigned i = 0; i < NumRes; i++) begin
      oldest[i] = mispredict[i];
      for (int unsigned j = 0; j < NumRes; j++) begin
        if (j != i && mispredict[j] && rob_younger(res_i[i].rob_id, res_i[j].rob_id)) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  // First valid resolution in port order.
  always_comb begin
    for (int unsigned i = 0; i < NumRes; i++) begin
      first_resolved[i] = res_i[i].valid;
      for (int unsigned j = 0; j < i; j++) begin
        if (res_i[j].valid) begin
          first_resolved[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    oldest_res     = '0;
    first_res      = '0;
    resolved_count = '0;
    for (int unsigned i = 0; i < NumRes; i++) begin
      oldest_res     = oldest_res | ({$bits(br_res_t) {oldest[i]}} & res_i[i]);
      first_res      = first_res | ({$bits(br_res_t) {first_resolved[i]}} & res_i[i]);
      resolved_count = resolved_count + 2'(res_i[i].valid);
    end
  end

  assign any_mispredict = |mispredict;
  assign any_resolved   = |first_resolved;

  br_res_t update_res;
  logic    unused_update_fields;

  assign update_res = any_mispredict ? oldest_res : first_res;

  // The update does not name the branch's ROB entry, checkpoint or redirect PC.
  assign unused_update_fields = ^{update_res.valid, update_res.rob_id, update_res.ckpt,
                                  update_res.next_pc};

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic           kill_valid_q;
  rob_id_t        kill_rob_id_q;
  ckpt_t          kill_ckpt_q;
  xlen_t          kill_next_pc_q;
  ftq_idx_t       kill_ftq_idx_q;
  logic           kill_taken_q;
  br_kind_e       kill_kind_q;
  logic           update_valid_q;
  xlen_t          update_pc_q;
  ftq_idx_t       update_ftq_idx_q;
  br_kind_e       update_kind_q;
  logic           update_taken_q;
  xlen_t          update_target_q;
  logic           update_mispredict_q;
  logic     [1:0] resolved_count_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      kill_valid_q     <= 1'b0;
      update_valid_q   <= 1'b0;
      resolved_count_q <= '0;
    end else begin
      kill_valid_q     <= any_mispredict && !flush_all_i;
      update_valid_q   <= any_resolved && !flush_all_i;
      resolved_count_q <= flush_all_i ? 2'd0 : resolved_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_mispredict) begin
      kill_rob_id_q  <= oldest_res.rob_id;
      kill_ckpt_q    <= oldest_res.ckpt;
      kill_next_pc_q <= oldest_res.next_pc;
      kill_ftq_idx_q <= oldest_res.ftq_idx;
      kill_taken_q   <= oldest_res.taken;
      kill_kind_q    <= oldest_res.kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_resolved) begin
      update_pc_q         <= update_res.pc;
      update_ftq_idx_q    <= update_res.ftq_idx;
      update_kind_q       <= update_res.kind;
      update_taken_q      <= update_res.taken;
      update_target_q     <= update_res.target;
      update_mispredict_q <= update_res.mispredict;
    end
  end

  assign br_kill_o           = kill_valid_q;
  assign br_rob_id_o         = kill_rob_id_q;
  assign br_ckpt_o           = kill_ckpt_q;

  assign redirect_valid_o    = kill_valid_q && !flush_all_i;
  assign redirect_pc_o       = kill_next_pc_q;
  assign redirect_ftq_idx_o  = kill_ftq_idx_q;
  assign redirect_taken_o    = kill_taken_q;
  assign redirect_kind_o     = kill_kind_q;

  assign update_valid_o      = update_valid_q && !flush_all_i;
  assign update_pc_o         = update_pc_q;
  assign update_ftq_idx_o    = update_ftq_idx_q;
  assign update_kind_o       = update_kind_q;
  assign update_taken_o      = update_taken_q;
  assign update_target_o     = update_target_q;
  assign update_mispredict_o = update_mispredict_q;

  assign resolved_count_o    = resolved_count_q;
  assign mispredict_o        = kill_valid_q;

endmodule
