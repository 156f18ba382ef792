// Bench classifier of the top-down dispatch slots, bound into wh_core (wh_topdown_mon_bind.sv)
// and written from the register reference ("Top-down accounting", events 54 to 59), not from
// the core's accounting unit. The slots are those of rename's dispatch stage RN2 (rename unit,
// "Group handling and timing"): RN2 takes decode's group in a cycle with decode's valid and
// ready, and ready is high when RN2 is empty or takes its last slots, so RN2 holds a group
// from the cycle after such a handshake until a cycle with ready. Each cycle the DecodeWidth
// slots go to one category: dispatched (the ROB allocation handshakes), recovery (a branch
// kill or a full flush, and every cycle after it until RN2 holds a group), front-end bound
// (RN2 held nothing or took all it held), memory bound (RN2 held instructions it did not take
// while the ROB head is a load or store that does not retire or rename stalls on the load or
// store queue), core bound otherwise. Latency: the counts of cycle C are in slots_q during
// C+1, the cycle in which the core's own classification of C reaches the performance
// monitor's input, where the counter check compares them. No handshakes (inputs only).
module wh_topdown_mon
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_i,
    // Decode to rename: the group rename holds and the cycle it takes all of it
    input logic [DecodeWidth-1:0] decode_valid_i,
    input logic                   decode_ready_i,
    // Rename to the ROB: allocation requests and the ROB's acceptance
    input logic [DecodeWidth-1:0] alloc_valid_i,
    input logic                   alloc_ready_i,
    // Kills: branch kill and full flush
    input logic                   br_kill_i,
    input logic                   flush_all_i,
    // ROB head: valid, a load or a store, retiring in slot 0
    input logic                   head_valid_i,
    input logic                   head_load_i,
    input logic                   head_store_i,
    input logic                   retire0_i,
    // Rename's load/store-queue stall increment (EV_LSQ_FULL)
    input logic [            2:0] lsq_stall_inc_i
);

  // Categories, in the order of events EV_TD_DISPATCHED to EV_TD_CORE.
  typedef enum int unsigned {
    TdDispatched = 0,
    TdRecovery   = 1,
    TdFrontend   = 2,
    TdMemory     = 3,
    TdCore       = 4
  } td_category_e;
  localparam int unsigned Categories = 5;
  localparam int unsigned CountWidth = 3;

  logic        [Categories-1:0][CountWidth-1:0] slots_q;  // the counts of the previous cycle
  logic                                         recovery_q;  // the previous cycle was in recovery
  logic                                         rn2_q;  // RN2 holds a group in this cycle

  int unsigned                                  dispatched;
  int unsigned                                  empty;
  bit                                           recovery;
  bit                                           held_back;
  bit                                           kill;
  bit                                           memory;

  always_comb begin
    dispatched = 0;
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j] && alloc_ready_i) dispatched++;
    end
    empty = DecodeWidth - dispatched;
    kill = br_kill_i || flush_all_i;
    // A kill or flush starts recovery; it lasts until RN2 holds an instruction again.
    recovery = kill || (recovery_q && !rn2_q);
    // RN2 held instructions and did not take them all this cycle.
    held_back = rn2_q && !decode_ready_i;
    memory = (lsq_stall_inc_i != '0) || (head_valid_i && (head_load_i || head_store_i) &&
                                         !retire0_i);
  end

  // +topdown_trace=<n>: the inputs and the classification of the first n cycles after reset.
  int unsigned trace_cycles;
  int unsigned cycle;
  initial if (!$value$plusargs("topdown_trace=%d", trace_cycles)) trace_cycles = 0;

  always @(posedge clk_i) begin
    if (!rst_i && cycle < trace_cycles) begin
      $display("TOPDOWN-MON %0d rn2 %b valid %b ready %b alloc %b/%b kill %b/%b head %b %b%b %b %s",
               cycle, rn2_q, decode_valid_i, decode_ready_i, alloc_valid_i, alloc_ready_i,
               br_kill_i, flush_all_i, head_valid_i, head_load_i, head_store_i, retire0_i,
               $sformatf("lsq %0d", lsq_stall_inc_i));
    end
    cycle <= rst_i ? 0 : cycle + 1;
    if (rst_i) begin
      recovery_q <= 1'b0;
      rn2_q      <= 1'b0;
      slots_q    <= '0;
    end else begin
      recovery_q <= recovery;
      // A kill or flush empties both rename stages; decode's handshake fills RN2; a cycle
      // with ready and no new group leaves it empty.
      if (kill) rn2_q <= 1'b0;
      else if (decode_ready_i) rn2_q <= decode_valid_i != '0;
      slots_q <= '0;
      slots_q[TdDispatched] <= CountWidth'(dispatched);
      if (recovery) slots_q[TdRecovery] <= CountWidth'(empty);
      else if (!held_back) slots_q[TdFrontend] <= CountWidth'(empty);
      else if (memory) slots_q[TdMemory] <= CountWidth'(empty);
      else slots_q[TdCore] <= CountWidth'(empty);
    end
  end

endmodule
