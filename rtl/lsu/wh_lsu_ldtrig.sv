// Load data triggers of one memory pipe (RISC-V External Debug Support, "Trigger Module",
// mcontrol6 with select 1 on loads, timing before). The pipe's write-back stage gives its
// completion (cpl_i, valid when live) with the loaded value (value_i, in its register) and
// the load's address-trigger matches from the address stage (am_i); check_i marks a load or
// LR that produced a value (an AMO's is not compared). The value, cut to the access size, is
// compared with the data triggers, the chains over both kinds of matches are evaluated, and
// the outcome is registered with the completion: cpl_o is that register one cycle after
// write-back while a load data trigger is enabled (armed), so the ROB sees the load done only
// with the compare's outcome; a firing chain makes the completion a breakpoint exception
// (EXC_TRIGGER_DEBUG for action 1, tval the load's address as carried). With no load data
// trigger enabled, cpl_o is cpl_i. The enables change only with a pipeline flush, which
// empties both stages, so the choice never drops or repeats a completion. The delayed
// completion is dropped in the cycle a kill names it: its branch mask (mask_i, registered with
// this cycle's resolved bits cleared) meets kill_mask, or flush_all.
module wh_lsu_ldtrig
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_i,
    input  br_mask_t  kill_mask_i,
    input  br_mask_t  resolve_mask_i,
    input  logic      flush_all_i,
    input  trig_set_t cfg_i,
    // Write-back stage
    input  complete_t cpl_i,
    input  br_mask_t  mask_i,          // the completing operation's branch mask
    input  xlen_t     value_i,
    input  mem_size_e size_i,
    input  logic      check_i,
    input  trig_vec_t am_i,
    // Completion to the ROB
    output complete_t cpl_o
);

  logic      armed;
  trig_vec_t dm;
  trig_hit_t hit;
  logic      fire;
  complete_t c_q;
  br_mask_t  mask_q;

  always_comb begin
    armed = 1'b0;
    for (int unsigned i = 0; i < TriggerCount; i++) begin
      armed = armed || (cfg_i[i].load && cfg_i[i].select);
    end
  end

  assign dm   = trig_vec(cfg_i, trig_data(value_i, size_i), TRIG_LOAD, trig_mem_size(size_i), 1'b1);
  assign hit  = trig_chain(cfg_i, am_i | dm);
  assign fire = check_i && !cpl_i.exc_valid && hit.fire;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      c_q.valid <= 1'b0;
    end else begin
      c_q.valid <= cpl_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_i.valid) begin
      c_q.rob_id      <= cpl_i.rob_id;
      mask_q          <= br_mask_resolve(mask_i, resolve_mask_i);
      c_q.exc_valid   <= cpl_i.exc_valid || fire;
      c_q.exc_cause   <= fire ? trig_cause(hit.debug) : cpl_i.exc_cause;
      c_q.exc_tval    <= cpl_i.exc_tval;
      c_q.refetch     <= cpl_i.refetch;
      c_q.flush_after <= cpl_i.flush_after;
    end
  end

  always_comb begin
    if (armed) begin
      cpl_o = c_q;
      cpl_o.valid = c_q.valid && !flush_all_i && !br_mask_killed(mask_q, kill_mask_i);
    end else begin
      cpl_o = cpl_i;
    end
  end

endmodule
