// Top-down accounting of dispatch slots: every cycle gives DecodeWidth slots at rename's
// dispatch stage RN2, and each slot is counted in exactly one category: dispatched (an
// instruction renamed into the ROB, each half of a pair counts), recovery (empty after a branch
// kill or a full flush, until RN2 holds an instruction of the new path), memory bound or core
// bound (empty while rename was not ready for decode's input, that is RN2 held instructions it
// did not take; memory bound when the ROB head is a load or store that does not retire this
// cycle or rename waits for load or store queue entries, core bound otherwise), front-end
// bound (empty slots while rename was ready: RN2 held nothing or took all it held).
// RN2's occupancy follows from decode's handshake: a cycle with ready loads decode's group (or
// nothing) into RN2 for the next cycle, a kill or flush empties it.
// Inputs are the interface signals between decode, rename, the ROB and the load-store unit,
// registered at the input, so that no rename, kill or commit logic reaches the
// classification; the ROB head signals are the commit broadcast's. Latency: the slots of
// cycle C are classified in C+1 and given to the monitor, which registers them at its input;
// over a window opened and closed by one mcountinhibit write each, the five categories still
// add up to DecodeWidth x mcycle exactly.
module wh_topdown
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_i,
    // Decode to rename: decode's group (in RN1) and rename's ready (RN2 empty or done)
    input logic                               decode_valid_i,  // slot 0 of the group is valid
    input logic                               decode_ready_i,
    // Rename to ROB: the slots dispatched this cycle (contiguous from slot 0)
    input logic             [DecodeWidth-1:0] dispatch_i,
    // Kills: branch kill and full flush (rename takes nothing in either cycle)
    input logic                               br_kill_i,
    input logic                               flush_all_i,
    // ROB head: valid, a load or store, retiring this cycle
    input logic                               head_valid_i,
    input logic                               head_mem_i,
    input logic                               head_retire_i,
    // Rename stalled on the load or store queue (its EV_LSQ_FULL increment)
    input logic                               lsq_stall_i,
          wh_perf_if.source                   perf_o
);

  localparam int unsigned IncWidth = 3;  // width of a performance-event increment

  if (DecodeWidth > (1 << IncWidth) - 1) begin : gen_width_check
    $error("wh_topdown: DecodeWidth must fit a performance-event increment");
  end

  typedef logic [IncWidth-1:0] inc_t;

  // ------------------------------------------------------------------------------------
  // Input registers: the signals of the previous cycle
  // ------------------------------------------------------------------------------------
  logic                   decode_valid_q;
  logic                   decode_ready_q;
  logic [DecodeWidth-1:0] dispatch_q;
  logic                   kill;
  logic                   head_valid_q;
  logic                   head_mem_q;
  logic                   head_retire_q;
  logic                   lsq_stall_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      decode_valid_q <= 1'b0;
      decode_ready_q <= 1'b0;
      dispatch_q     <= '0;
      kill           <= 1'b0;
      head_valid_q   <= 1'b0;
      head_mem_q     <= 1'b0;
      head_retire_q  <= 1'b0;
      lsq_stall_q    <= 1'b0;
    end else begin
      decode_valid_q <= decode_valid_i;
      decode_ready_q <= decode_ready_i;
      dispatch_q     <= dispatch_i;
      kill           <= br_kill_i || flush_all_i;
      head_valid_q   <= head_valid_i;
      head_mem_q     <= head_mem_i;
      head_retire_q  <= head_retire_i;
      lsq_stall_q    <= lsq_stall_i;
    end
  end

  // ------------------------------------------------------------------------------------
  // RN2 occupancy in the registered cycle: a cycle with ready moves decode's group (or
  // nothing) into RN2, a kill or flush empties RN2 and RN1 takes nothing in that cycle.
  // ------------------------------------------------------------------------------------
  logic rn2_valid_q;
  logic rn2_valid_d;

  always_comb begin
    rn2_valid_d = rn2_valid_q;
    if (kill) begin
      rn2_valid_d = 1'b0;
    end else if (decode_ready_q) begin
      rn2_valid_d = decode_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rn2_valid_q <= 1'b0;
    end else begin
      rn2_valid_q <= rn2_valid_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // Recovery state: from a kill or flush until RN2 holds an instruction again. Decode and
  // rename drop their groups on either, so the first group RN2 holds after it is of the new
  // path; the cycle in which that group waits in RN1 is still a recovery cycle.
  // ------------------------------------------------------------------------------------
  logic recovery_q;
  logic recovery_d;
  logic in_recovery;

  assign in_recovery = kill || (recovery_q && !rn2_valid_q);
  assign recovery_d  = in_recovery;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      recovery_q <= 1'b0;
    end else begin
      recovery_q <= recovery_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // Slot classification of the registered cycle
  // ------------------------------------------------------------------------------------
  inc_t n_disp;
  inc_t n_empty;
  logic backend;  // the back end could not take the empty slots
  logic memory;

  always_comb begin
    n_disp = '0;
    for (int j = 0; j < DecodeWidth; j++) begin
      n_disp = n_disp + inc_t'(dispatch_q[j]);
    end
  end

  assign n_empty = inc_t'(DecodeWidth) - n_disp;
  // Back-end stalls are classified before the front end. Rename's ready does not depend on
  // decode's valid and is high whenever RN2 is empty or takes its last slots (kill and flush
  // cycles aside, which are recovery), so a cycle without ready is one in which RN2 held
  // instructions it did not take, whether or not decode offered a group. A cycle with ready
  // in which RN2 was empty (a group still in RN1 after a bubble) is front-end bound.
  assign backend = !decode_ready_q;
  assign memory  = lsq_stall_q || (head_valid_q && head_mem_q && !head_retire_q);

  inc_t rec_inc;
  inc_t fe_inc;
  inc_t mem_inc;
  inc_t core_inc;

  always_comb begin
    rec_inc  = '0;
    fe_inc   = '0;
    mem_inc  = '0;
    core_inc = '0;
    if (in_recovery) begin
      rec_inc = n_empty;
    end else if (!backend) begin
      fe_inc = n_empty;
    end else if (memory) begin
      mem_inc = n_empty;
    end else begin
      core_inc = n_empty;
    end
  end

  // The monitor registers the increments at its input.
  always_comb begin
    perf_o.inc                      = '0;
    perf_o.inc[EV_TD_DISPATCHED]    = n_disp;
    perf_o.inc[EV_TD_RECOVERY]      = rec_inc;
    perf_o.inc[EV_TD_FRONTEND]      = fe_inc;
    perf_o.inc[EV_TD_MEMORY]        = mem_inc;
    perf_o.inc[EV_TD_CORE]          = core_inc;
    perf_o.inc[EV_TD_DISP_RECOVERY] = n_disp + rec_inc;
  end

endmodule
