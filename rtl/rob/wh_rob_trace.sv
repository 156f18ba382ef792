// Commit trace register: one retirement group a cycle, registered, so trace_o shows in cycle
// C+1 what retired (or trapped) in cycle C. Slot fields come from the head entries (the
// destination register's number, not its value), the memory write from the LSU's oldest
// uncommitted store when it belongs to the retiring store.
// itype of a conditional branch: taken (5) or not taken (4) from the entry's direction bit (the
// prediction, corrected by the branch unit's kill), in every slot. trap_pc is the pc the trap
// saves (a WFI woken by an interrupt retires first: its successor).
module wh_rob_trace
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Retirement of this cycle
    input logic [CommitWidth-1:0] retire_i,
    input rob_id_t [CommitWidth-1:0] head_id_i,
    input rob_alloc_t [CommitWidth-1:0] head_entry_i,
    input logic [CommitWidth-1:0] head_taken_i,  // direction of a branch in the slot
    input logic trap_i,
    input logic interrupt_i,
    input logic [4:0] cause_i,
    input xlen_t tval_i,
    input xlen_t trap_pc_i,
    input priv_e priv_i,
    wh_store_info_if.rob store_i,  // memory write of the retiring store
    wh_trace_if.rob trace_o  // registered trace
);

  localparam int unsigned SlotBits = 2;  // width of trace_o.mem_slot
  localparam logic [3:0] ItypeNone = 4'd0;
  localparam logic [3:0] ItypeNotTaken = 4'd4;
  localparam logic [3:0] ItypeTaken = 4'd5;

  if (CommitWidth > (1 << SlotBits)) begin : gen_width_check
    $error("wh_rob_trace: the trace names at most four slots");
  end

  function automatic logic is_cond_branch(fu_e fu, op_e op);
    return (fu == FU_BRU) && (op inside {OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU});
  endfunction

  logic [CommitWidth-1:0][3:0] itype;
  logic                        mem_valid;
  logic [   SlotBits-1:0]      mem_slot;
  logic [            2:0]      count;

  always_comb begin
    for (int j = 0; j < CommitWidth; j++) begin
      itype[j] = ItypeNone;
      if (is_cond_branch(head_entry_i[j].fu, head_entry_i[j].op)) begin
        itype[j] = head_taken_i[j] ? ItypeTaken : ItypeNotTaken;
      end
    end
  end

  always_comb begin
    mem_valid = 1'b0;
    mem_slot  = '0;
    count     = '0;
    for (int j = 0; j < CommitWidth; j++) begin
      count = count + 3'(retire_i[j]);
      if (retire_i[j] && head_entry_i[j].is_store && store_i.valid &&
          (store_i.rob_id == head_id_i[j])) begin
        mem_valid = 1'b1;
        mem_slot  = SlotBits'(j);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      trace_o.valid      <= 1'b0;
      trace_o.slot_valid <= '0;
      trace_o.trap       <= 1'b0;
      trace_o.mem_valid  <= 1'b0;
    end else begin
      trace_o.valid      <= (retire_i != '0) || trap_i;
      trace_o.slot_valid <= retire_i;
      trace_o.trap       <= trap_i;
      trace_o.mem_valid  <= mem_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((retire_i != '0) || trap_i) begin
      trace_o.iretire   <= count;
      trace_o.interrupt <= interrupt_i;
      trace_o.cause     <= cause_i;
      trace_o.tval      <= tval_i;
      trace_o.trap_pc   <= trap_pc_i;
      trace_o.priv      <= priv_i;
      trace_o.mem_slot  <= mem_slot;
      trace_o.mem_addr  <= store_i.vaddr;
      trace_o.mem_data  <= store_i.data;
      trace_o.mem_size  <= store_i.size;
      for (int j = 0; j < CommitWidth; j++) begin
        trace_o.slot_pc[j]       <= head_entry_i[j].pc;
        trace_o.slot_instr[j]    <= head_entry_i[j].instr;
        trace_o.slot_rvc[j]      <= head_entry_i[j].is_rvc;
        trace_o.slot_itype[j]    <= itype[j];
        trace_o.slot_rd_valid[j] <= head_entry_i[j].rd_valid;
        trace_o.slot_rd[j]       <= head_entry_i[j].rd;
      end
    end
  end

endmodule
