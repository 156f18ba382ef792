// Branch resolution broadcast: the kill and resolve masks of the branches resolved in one
// cycle, the oldest mispredicted branch, the fetch redirect and the predictor update.
// Latency: resolutions in cycle C drive, from flops, in C+1: br_kill, kill_mask (the bits of
// the branches that mispredicted in C), br_rob_id/br_ckpt of the oldest of them, and
// resolve_mask (the bits of the branches with a checkpoint that resolved as predicted in C
// and that no mispredict of C kills); the redirect and the predictor update also in C+1.
// Resolutions must already exclude branches killed in C. A mispredict is the oldest, and a
// resolution is killed by a mispredict of the same cycle, by the ROB-identifier order of
// the resolutions of C (three compares among the ports). The redirect and update fields
// are registered per port with one-hot selects and picked in C+1.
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
    output br_mask_t              kill_mask_o,
    // Branches resolved as predicted
    output br_mask_t              resolve_mask_o,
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

  logic     [NumRes-1:0] mispredict;
  logic     [NumRes-1:0] killed_by_mispredict;
  logic     [NumRes-1:0] oldest;
  logic     [NumRes-1:0] resolved_as_predicted;
  br_mask_t              kill_mask;
  br_mask_t              resolve_mask;
  rob_id_t               oldest_rob_id;
  ckpt_t                 oldest_ckpt;
  logic     [NumRes-1:0] first_resolved;
  logic                  any_mispredict;
  logic                  any_resolved;
  logic     [       1:0] resolved_count;

  always_comb begin
    for (int unsigned i = 0; i < NumRes; i++) begin
      mispredict[i] = res_i[i].valid && res_i[i].mispredict;
    end
  end

  // A resolution is killed by a mispredict of the same cycle when it is younger than it; a
  // mispredict is the oldest when no other mispredict of the cycle kills it.
  always_comb begin
    for (int unsigned i = 0; i < NumRes; i++) begin
      killed_by_mispredict[i] = 1'b0;
      for (int unsigned j = 0; j < NumRes; j++) begin
        if (j != i && mispredict[j] && rob_younger(res_i[i].rob_id, res_i[j].rob_id)) begin
          killed_by_mispredict[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRes; i++) begin
      oldest[i] = mispredict[i] && !killed_by_mispredict[i];
      resolved_as_predicted[i] = res_i[i].valid && !res_i[i].mispredict &&
                                 res_i[i].has_ckpt && !killed_by_mispredict[i];
    end
  end

  // Every branch that can mispredict in execute owns a checkpoint, so each mispredict adds
  // its bit to the kill mask; a younger mispredict's bit is redundant but harmless (every
  // holder of it also holds the older one's).
  always_comb begin
    kill_mask    = '0;
    resolve_mask = '0;
    for (int unsigned i = 0; i < NumRes; i++) begin
      if (mispredict[i]) begin
        kill_mask = kill_mask | br_mask_bit(res_i[i].ckpt);
      end
      if (resolved_as_predicted[i]) begin
        resolve_mask = resolve_mask | br_mask_bit(res_i[i].ckpt);
      end
    end
  end

  // ROB entry and checkpoint of the oldest mispredict: a one-hot AND-OR before the flops.
  always_comb begin
    oldest_rob_id = '0;
    oldest_ckpt   = '0;
    for (int unsigned i = 0; i < NumRes; i++) begin
      oldest_rob_id = oldest_rob_id | ({$bits(rob_id_t) {oldest[i]}} & res_i[i].rob_id);
      oldest_ckpt   = oldest_ckpt | ({$bits(ckpt_t) {oldest[i]}} & res_i[i].ckpt);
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
    resolved_count = '0;
    for (int unsigned i = 0; i < NumRes; i++) begin
      resolved_count = resolved_count + 2'(res_i[i].valid);
    end
  end

  assign any_mispredict = |mispredict;
  assign any_resolved   = |first_resolved;

  // ---------------------------------------------------------------------------------------
  // Registers: each resolution, the selects and the valid bits
  // ---------------------------------------------------------------------------------------
  br_res_t  [NumRes-1:0] res_q;
  logic     [NumRes-1:0] kill_sel_q;
  logic     [NumRes-1:0] update_sel_q;
  logic                  kill_valid_q;
  br_mask_t              kill_mask_q;
  br_mask_t              resolve_mask_q;
  rob_id_t               br_rob_id_q;
  ckpt_t                 br_ckpt_q;
  logic                  update_valid_q;
  logic     [       1:0] resolved_count_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      kill_valid_q     <= 1'b0;
      kill_mask_q      <= '0;
      resolve_mask_q   <= '0;
      update_valid_q   <= 1'b0;
      resolved_count_q <= '0;
    end else begin
      kill_valid_q     <= any_mispredict && !flush_all_i;
      kill_mask_q      <= flush_all_i ? '0 : kill_mask;
      resolve_mask_q   <= flush_all_i ? '0 : resolve_mask;
      update_valid_q   <= any_resolved && !flush_all_i;
      resolved_count_q <= flush_all_i ? 2'd0 : resolved_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_mispredict) begin
      br_rob_id_q <= oldest_rob_id;
      br_ckpt_q   <= oldest_ckpt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_resolved) begin
      kill_sel_q   <= oldest;
      update_sel_q <= any_mispredict ? oldest : first_resolved;
    end
  end

  for (genvar i = 0; i < NumRes; i++) begin : gen_res_reg
    always_ff @(posedge clk_i) begin
      if (res_i[i].valid) begin
        res_q[i] <= res_i[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output selects (one-hot AND-OR)
  // ---------------------------------------------------------------------------------------
  br_res_t kill_res;
  br_res_t update_res;
  logic    unused_res_fields;

  always_comb begin
    kill_res   = '0;
    update_res = '0;
    for (int unsigned i = 0; i < NumRes; i++) begin
      kill_res   = kill_res | ({$bits(br_res_t) {kill_sel_q[i]}} & res_q[i]);
      update_res = update_res | ({$bits(br_res_t) {update_sel_q[i]}} & res_q[i]);
    end
  end

  // The redirect names neither the branch's PC, target, ROB entry nor masks (those of the
  // kill come from their own flops); the update names no ROB entry, mask or redirect PC.
  assign unused_res_fields = ^{kill_res.valid, kill_res.mispredict, kill_res.pc, kill_res.target,
                               kill_res.rob_id, kill_res.has_ckpt, kill_res.ckpt,
                               kill_res.br_mask, update_res.valid, update_res.rob_id,
                               update_res.has_ckpt, update_res.ckpt, update_res.br_mask,
                               update_res.next_pc};

  assign br_kill_o = kill_valid_q;
  assign br_rob_id_o = br_rob_id_q;
  assign br_ckpt_o = br_ckpt_q;
  assign kill_mask_o = kill_mask_q;
  assign resolve_mask_o = resolve_mask_q;

  assign redirect_valid_o = kill_valid_q && !flush_all_i;
  assign redirect_pc_o = kill_res.next_pc;
  assign redirect_ftq_idx_o = kill_res.ftq_idx;
  assign redirect_taken_o = kill_res.taken;
  assign redirect_kind_o = kill_res.kind;

  assign update_valid_o = update_valid_q && !flush_all_i;
  assign update_pc_o = update_res.pc;
  assign update_ftq_idx_o = update_res.ftq_idx;
  assign update_kind_o = update_res.kind;
  assign update_taken_o = update_res.taken;
  assign update_target_o = update_res.target;
  assign update_mispredict_o = update_res.mispredict;

  assign resolved_count_o = resolved_count_q;
  assign mispredict_o = kill_valid_q;

endmodule
