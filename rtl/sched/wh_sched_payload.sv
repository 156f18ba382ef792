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

  localparam int unsigned UopBits = $bits(exec_uop_t);

  exec_uop_t [IqEntries-1:0] head_q;
  exec_uop_t [IqEntries-1:0] tail_q;

  for (genvar i = 0; i < IqEntries; i++) begin : gen_entry
    logic      we;
    exec_uop_t head_wr;
    exec_uop_t tail_wr;

    assign we = |write_slot_i[i];

    always_comb begin
      head_wr = '0;
      tail_wr = '0;
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        head_wr = head_wr | ({UopBits{write_slot_i[i][w]}} & disp_entry_i[w].head);
        tail_wr = tail_wr | ({UopBits{write_slot_i[i][w]}} & disp_entry_i[w].tail);
      end
    end

    always_ff @(posedge clk_i) begin
      if (we) begin
        head_q[i] <= head_wr;
        tail_q[i] <= tail_wr;
      end
    end
  end

  function automatic exec_uop_t read_onehot(iq_vec_t sel, exec_uop_t [IqEntries-1:0] data);
    logic [UopBits-1:0] acc;
    acc = '0;
    for (int unsigned i = 0; i < IqEntries; i++) begin
      acc = acc | ({UopBits{sel[i]}} & data[i]);
    end
    return exec_uop_t'(acc);
  endfunction

  for (genvar p = 0; p < IssuePorts; p++) begin : gen_head_read
    assign head_o[p] = read_onehot(rd_sel_i[p], head_q);
  end

  for (genvar k = 0; k < AluLanes; k++) begin : gen_tail_read
    assign tail_o[k] = read_onehot(rd_sel_i[k], tail_q);
  end

endmodule
