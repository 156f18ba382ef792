// Payload storage: the head and tail exec_uop_t of every issue-queue entry, at the entry's
// index. DecodeWidth dispatch write ports, DecodeWidth attach write ports (a tail written into
// the entry its head's slot wrote in the previous cycle), one head read per issue port and one
// tail read per pair port (ALU0, ALU1, BRU). Each entry is a pair of enabled registers of its
// own (no reset), not an element of one array, so synthesis keeps flops and infers no memory;
// the reads are one-hot AND-OR multiplexers (see the scheduler's unit document for why no RAM
// wrapper).
// Latency: written at the end of the dispatch or attach cycle; a read is combinational from
// the registered one-hot grant, in the register-read stage. An entry freed at select and
// written again in the register-read cycle still reads its old contents in that cycle.
// Handshakes: none; write_slot_i[i] and attach_slot_i[i] are one-hot or zero and never both
// set for one entry (an attach writes a valid entry, dispatch a free one); rd_sel_i[p] is
// one-hot or zero (an all-zero select reads zero).
module wh_sched_payload
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_sched_pkg::*;
(
    input  logic                                            clk_i,
    // Dispatch write ports: slot values and, per entry, the slot that writes it
    input  iq_dispatch_t [DecodeWidth-1:0]                  disp_entry_i,
    input  logic         [  IqEntries-1:0][DecodeWidth-1:0] write_slot_i,
    // Attach write ports: tails and, per entry, the slot that attaches to it
    input  exec_uop_t    [DecodeWidth-1:0]                  attach_tail_i,
    input  logic         [  IqEntries-1:0][DecodeWidth-1:0] attach_slot_i,
    // Read ports: per issue port, the one-hot entry in the register-read stage
    input  iq_vec_t      [ IssuePorts-1:0]                  rd_sel_i,
    output exec_uop_t    [ IssuePorts-1:0]                  head_o,
    output exec_uop_t    [  PairPorts-1:0]                  tail_o
);

  // Register outputs of every entry, gathered for the read multiplexers.
  exec_uop_t [IqEntries-1:0] head_all;
  exec_uop_t [IqEntries-1:0] tail_all;

  for (genvar i = 0; i < IqEntries; i++) begin : gen_entry
    exec_uop_t head_q;
    exec_uop_t tail_q;
    exec_uop_t head_wdata;
    exec_uop_t tail_wdata;
    logic      head_we;
    logic      tail_we;

    // One-hot slot selects: AND-OR of the slots' values.
    always_comb begin
      head_wdata = '0;
      tail_wdata = '0;
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        if (write_slot_i[i][w]) head_wdata = head_wdata | disp_entry_i[w].head;
        if (write_slot_i[i][w]) tail_wdata = tail_wdata | disp_entry_i[w].tail;
        if (attach_slot_i[i][w]) tail_wdata = tail_wdata | attach_tail_i[w];
      end
    end

    assign head_we = |write_slot_i[i];
    assign tail_we = |write_slot_i[i] | |attach_slot_i[i];

    always_ff @(posedge clk_i) begin
      if (head_we) begin
        head_q <= head_wdata;
      end
      if (tail_we) begin
        tail_q <= tail_wdata;
      end
    end

    assign head_all[i] = head_q;
    assign tail_all[i] = tail_q;
  end

  // AND-OR read multiplexers, written as a conditional OR (the same logic).
  always_comb begin
    head_o = '0;
    tail_o = '0;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned p = 0; p < IssuePorts; p++) begin
        if (rd_sel_i[p][i]) head_o[p] = head_o[p] | head_all[i];
      end
      for (int unsigned k = 0; k < PairPorts; k++) begin
        if (rd_sel_i[k][i]) tail_o[k] = tail_o[k] | tail_all[i];
      end
    end
  end

endmodule
