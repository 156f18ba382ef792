// Payload storage: the head and tail exec_uop_t of every issue-queue entry, at the entry's
// index. DecodeWidth write ports (dispatch), one head read per issue port and one tail read per
// ALU lane. Enabled flops without reset and one-hot AND-OR read multiplexers: the 1R1W RAM
// wrapper cannot give DecodeWidth writes and eight reads without banked copies of several
// times the size (see the scheduler's unit document).
// Latency: written at the end of the dispatch cycle; a read is combinational from the
// registered one-hot grant, in the register-read stage. An entry freed at select and written
// again in the register-read cycle still reads its old contents in that cycle.
// Handshakes: none; write_slot_i[i] is one-hot or zero, rd_sel_i[p] is one-hot or zero (an
// all-zero select reads zero).
module wh_sched_payload
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_sched_pkg::*;
(
    input  logic                                            clk_i,
    // Write ports: dispatch slot values and, per entry, the slot that writes it
    input  iq_dispatch_t [DecodeWidth-1:0]                  disp_entry_i,
    input  logic         [  IqEntries-1:0][DecodeWidth-1:0] write_slot_i,
    // Read ports: per issue port, the one-hot entry in the register-read stage
    input  iq_vec_t      [ IssuePorts-1:0]                  rd_sel_i,
    output exec_uop_t    [ IssuePorts-1:0]                  head_o,
    output exec_uop_t    [   AluLanes-1:0]                  tail_o
);

  // Unpacked, so that a simulator keeps one element per entry rather than one wide vector.
  exec_uop_t head_q[IqEntries];
  exec_uop_t tail_q[IqEntries];

  // Each entry takes the slot that writes it (write_slot_i[i] is one-hot or zero).
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        if (write_slot_i[i][w]) begin
          head_q[i] <= disp_entry_i[w].head;
          tail_q[i] <= disp_entry_i[w].tail;
        end
      end
    end
  end

  // AND-OR read multiplexers, written as a conditional OR (the same logic).
  always_comb begin
    head_o = '0;
    tail_o = '0;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned p = 0; p < IssuePorts; p++) begin
        if (rd_sel_i[p][i]) head_o[p] = head_o[p] | head_q[i];
      end
      for (int unsigned k = 0; k < AluLanes; k++) begin
        if (rd_sel_i[k][i]) tail_o[k] = tail_o[k] | tail_q[i];
      end
    end
  end

endmodule
