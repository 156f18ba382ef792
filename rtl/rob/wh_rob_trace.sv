// Commit trace register: one retirement group a cycle, registered from the commit broadcast,
// so trace_o shows in cycle C+2 what retired (or trapped) in cycle C (the broadcast of C+1 is
// its input). Slot fields come from the retiring entries (the destination register's number,
// not its value), the memory write from the LSU's oldest store not yet marked committed: in
// the broadcast cycle that is the store of the broadcast, as the LSU marks it at the end of
// that cycle.
// itype of a conditional branch: taken (5) or not taken (4) from the entry's direction bit (the
// prediction, corrected by the branch unit's kill), in every slot. trap_pc is the pc the trap
// saves (a WFI woken by an interrupt retires first: its successor).
module wh_rob_trace
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Commit broadcast of this cycle (the retirements decided in the previous one)
    input logic [CommitWidth-1:0] retire_i,
    input rob_id_t [CommitWidth-1:0] id_i,  // ROB identifiers of the slots
    input xlen_t [CommitWidth-1:0] pc_i,
    input logic [CommitWidth-1:0][31:0] instr_i,
    input logic [CommitWidth-1:0] rvc_i,
    input logic [CommitWidth-1:0] cond_i,  // a conditional branch
    input logic [CommitWidth-1:0] taken_i,  // ... and its direction
    input logic [CommitWidth-1:0] rd_valid_i,
    input areg_t [CommitWidth-1:0] rd_i,
    input logic [CommitWidth-1:0] is_store_i,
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

  logic [CommitWidth-1:0][3:0] itype;
  logic                        mem_valid;
  logic [   SlotBits-1:0]      mem_slot;
  logic [            2:0]      count;

  always_comb begin
    for (int j = 0; j < CommitWidth; j++) begin
      itype[j] = ItypeNone;
      if (cond_i[j]) begin
        itype[j] = taken_i[j] ? ItypeTaken : ItypeNotTaken;
      end
    end
  end

  always_comb begin
    mem_valid = 1'b0;
    mem_slot  = '0;
    count     = '0;
    for (int j = 0; j < CommitWidth; j++) begin
      count = count + 3'(retire_i[j]);
      if (retire_i[j] && is_store_i[j] && store_i.valid && (store_i.rob_id == id_i[j])) begin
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
        trace_o.slot_pc[j]       <= pc_i[j];
        trace_o.slot_instr[j]    <= instr_i[j];
        trace_o.slot_rvc[j]      <= rvc_i[j];
        trace_o.slot_itype[j]    <= itype[j];
        trace_o.slot_rd_valid[j] <= rd_valid_i[j];
        trace_o.slot_rd[j]       <= rd_i[j];
      end
    end
  end

endmodule
