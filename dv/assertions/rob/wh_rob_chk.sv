// Checker for wh_rob, bound to the module type: retirement contiguous from slot 0, only done
// and present entries retire, at most one store a cycle, a flush is broadcast with its
// redirect in the next cycle,
// allocation only while ready, a trap retires nothing (but a WFI that an interrupt wakes: the
// interrupt is taken on the instruction after it) and always flushes, completion
// reports name only instructions in flight; debug mode: an entry retires nothing, flushes and
// happens only outside debug mode, no interrupt is taken in debug mode, DRET retires only in
// debug mode, at most one instruction retires a cycle while single-stepping; triggers: an
// entry marked by an execute trigger never retires, no entry is marked in debug mode, and a
// marked slot 0 at the head is taken at once (trap or debug entry, with a flush); commit
// broadcast: commit_o carries in C+1 the retirements decided in C, with the flush of that
// decision, and no head operation is offered in the broadcast cycle of a flush.
module wh_rob_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_i,
    input logic       [CommitWidth-1:0] retire,
    input logic       [CommitWidth-1:0] head_valid,
    input logic       [CommitWidth-1:0] head_done,
    input rob_alloc_t [CommitWidth-1:0] head_entry,
    input logic                         flush,
    input logic                         trap,
    input logic                         redirect_valid,
    input logic                         flush_bcast,
    input logic       [DecodeWidth-1:0] alloc_valid,
    input logic                         alloc_ready,
    input logic       [            6:0] report_valid,
    input logic       [            6:0] report_in_window,
    input logic                         trap_interrupt,
    input logic                         debug_mode,
    input logic                         debug_entry,
    input logic                         dret,
    input logic                         step_one,
    input logic                         sfence,
    input logic       [CommitWidth-1:0] head_trig,
    input trig_hit_t  [DecodeWidth-1:0] alloc_trig,
    input logic       [CommitWidth-1:0] bcast_valid,
    input logic                         bcast_head_valid
);

  function automatic logic contiguous(logic [CommitWidth-1:0] v);
    logic hole;
    hole = 1'b0;
    for (int k = 0; k < CommitWidth; k++) begin
      if (!v[k]) hole = 1'b1;
      else if (hole) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned stores(logic [CommitWidth-1:0] r,
                                         rob_alloc_t [CommitWidth-1:0] e);
    int unsigned n;
    n = 0;
    for (int k = 0; k < CommitWidth; k++) n += int'(r[k] && e[k].is_store);
    return n;
  endfunction

  RobRetireContiguous_A :
  assert property (@(posedge clk_i) disable iff (rst_i) contiguous(retire));
  RobRetireDone_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (retire & ~(head_valid & head_done)) == '0);
  RobOneStore_A :
  assert property (@(posedge clk_i) disable iff (rst_i) stores(retire, head_entry) <= 1);
  RobFlushRedirect_A :
  assert property (@(posedge clk_i) disable iff (rst_i) flush |=> (redirect_valid && flush_bcast));
  RobBcastAfterFlush_A :
  assert property (@(posedge clk_i) disable iff (rst_i) flush_bcast |-> $past(flush));
  // In the broadcast cycle the ROB is empty and nothing retires.
  RobNothingAfterFlush_A :
  assert property (@(posedge clk_i) disable iff (rst_i) flush_bcast |-> (head_valid == '0));
  logic [CommitWidth-1:0] retire_q;  // the retirements of the previous cycle
  always_ff @(posedge clk_i) begin
    retire_q <= rst_i ? '0 : retire;
  end
  RobBcastRetire_A :
  assert property (@(posedge clk_i) disable iff (rst_i) bcast_valid == retire_q);
  RobBcastNoHeadOnFlush_A :
  assert property (@(posedge clk_i) disable iff (rst_i) flush_bcast |-> !bcast_head_valid);
  RobAllocWhenReady_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (alloc_valid != '0) |-> alloc_ready);
  // A trap retires nothing, except an interrupt taken on the successor of slot 0 when slot 0
  // is a WFI or a finished memory access (which retires alone in that decision).
  RobTrapRetiresNothing_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
                   trap |-> ((retire == '0) || (trap_interrupt && (retire == CommitWidth'(1)) &&
                                                (((head_entry[0].fu == FU_SYS) &&
                                                  (head_entry[0].op == OP_WFI)) ||
                                                 head_entry[0].is_load ||
                                                 head_entry[0].is_store))));
  // SFENCE.VMA retires only after the TLB update it requested (sfence pulse, then wait).
  RobSfenceAfterUpdate_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
                   (retire[0] && (head_entry[0].fu == FU_SYS) &&
                    (head_entry[0].op == OP_SFENCE_VMA)) |-> $past(
      sfence, 2
  ));
  RobTrapFlushes_A :
  assert property (@(posedge clk_i) disable iff (rst_i) trap |-> flush);
  // Execution units drop the reports of killed instructions after the kill cycle (for a
  // flush, the broadcast cycle, in which the ROB is already empty).
  RobReportInFlight_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
                   !flush_bcast |-> ((report_valid & ~report_in_window) == '0));

  RobDebugEntryFlushes_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
                   debug_entry |-> (flush && (retire == '0) && !debug_mode && !trap));
  RobNoIrqInDebug_A :
  assert property (@(posedge clk_i) disable iff (rst_i) debug_mode |-> !(trap && trap_interrupt));
  RobDretInDebug_A :
  assert property (@(posedge clk_i) disable iff (rst_i) dret |-> (debug_mode && retire[0] && flush));
  RobStepOne_A :
  assert property (@(posedge clk_i) disable iff (rst_i) step_one |-> (retire[CommitWidth-1:1] == '0));
  // After a debug entry the next cycle is in debug mode (halted).
  RobDebugModeAfterEntry_A :
  assert property (@(posedge clk_i) disable iff (rst_i) debug_entry |=> debug_mode);

  RobTriggerNoRetire_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (retire & head_trig & head_valid) == '0);
  function automatic logic any_fire(trig_hit_t [DecodeWidth-1:0] h);
    for (int j = 0; j < DecodeWidth; j++) if (h[j].fire) return 1'b1;
    return 1'b0;
  endfunction

  RobTriggerNotInDebug_A :
  assert property (@(posedge clk_i) disable iff (rst_i) debug_mode |-> !any_fire(alloc_trig));
  RobTriggerTaken_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (head_valid[0] && head_trig[0]) |-> flush);

endmodule
