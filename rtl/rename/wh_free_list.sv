// Free list of physical registers: a FIFO of register numbers in flops. Allocation takes up to
// DecodeWidth registers from the head per cycle (alloc_preg_o[k] is the k-th free register);
// commit pushes up to CommitWidth freed registers at the tail. A second head pointer advances
// with committed allocations, so flush_i returns every speculatively allocated register by
// moving the head back to it; restore_i (branch kill) moves the head to a checkpointed value.
// Latency: outputs are combinational from the pointers; all updates take effect next cycle.
// Registers 1..31 are mapped at reset (0 is x0 and never allocated), so the list starts with
// PhysRegs - 32 entries, which is also the most it can ever hold.
module wh_free_list
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned FreeRegs = PhysRegs - 32,
    localparam int unsigned IdxWidth = $clog2(FreeRegs),
    localparam int unsigned Depth    = 1 << IdxWidth,
    localparam int unsigned PtrWidth = IdxWidth + 1
) (
    input  logic                              clk_i,
    input  logic                              rst_i,
    // Allocation
    output preg_t [          DecodeWidth-1:0] alloc_preg_o,
    output logic  [             PtrWidth-1:0] free_count_o,
    input  logic                              alloc_en_i,
    input  logic  [$clog2(DecodeWidth+1)-1:0] alloc_count_i,
    output logic  [             PtrWidth-1:0] head_o,
    // Recovery
    input  logic                              restore_i,
    input  logic  [             PtrWidth-1:0] restore_head_i,
    input  logic                              flush_i,
    // Commit: frees and committed allocations
    input  logic  [          CommitWidth-1:0] free_valid_i,
    input  preg_t [          CommitWidth-1:0] free_preg_i,
    input  logic  [$clog2(CommitWidth+1)-1:0] commit_alloc_count_i
);

  localparam int unsigned FreeCntWidth = $clog2(CommitWidth + 1);

  if (PhysRegs < 33) begin : gen_regs_check
    $error("wh_free_list: PhysRegs must exceed the 32 architectural registers");
  end

  preg_t [Depth-1:0] entry_q;
  preg_t [Depth-1:0] entry_d;
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] head_d;
  logic [PtrWidth-1:0] commit_head_q;
  logic [PtrWidth-1:0] commit_head_d;
  logic [PtrWidth-1:0] tail_q;
  logic [PtrWidth-1:0] tail_d;

  // Allocation reads: the next DecodeWidth entries from the head.
  for (genvar k = 0; k < DecodeWidth; k++) begin : gen_alloc_read
    logic [IdxWidth-1:0] idx;
    assign idx             = IdxWidth'(head_q + PtrWidth'(k));
    assign alloc_preg_o[k] = entry_q[idx];
  end

  assign free_count_o = tail_q - head_q;
  assign head_o       = head_q;

  // Frees are compacted at the tail in commit order.
  always_comb begin
    logic [FreeCntWidth-1:0] pos;
    entry_d = entry_q;
    pos     = '0;
    for (int k = 0; k < CommitWidth; k++) begin
      if (free_valid_i[k]) begin
        entry_d[IdxWidth'(tail_q+PtrWidth'(pos))] = free_preg_i[k];
        pos = pos + 1'b1;
      end
    end
    tail_d = tail_q + PtrWidth'(pos);
  end

  assign commit_head_d = commit_head_q + PtrWidth'(commit_alloc_count_i);

  // Flush wins over a checkpoint restore; neither happens in a cycle that allocates.
  always_comb begin
    if (flush_i) begin
      head_d = commit_head_d;
    end else if (restore_i) begin
      head_d = restore_head_i;
    end else if (alloc_en_i) begin
      head_d = head_q + PtrWidth'(alloc_count_i);
    end else begin
      head_d = head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_q        <= '0;
      commit_head_q <= '0;
      tail_q        <= PtrWidth'(FreeRegs);
    end else begin
      head_q        <= head_d;
      commit_head_q <= commit_head_d;
      tail_q        <= tail_d;
    end
  end

  // The contents define which registers are free, so they are reset like control state.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int i = 0; i < Depth; i++) begin
        entry_q[i] <= (i < FreeRegs) ? preg_t'(32 + i) : '0;
      end
    end else begin
      entry_q <= entry_d;
    end
  end

endmodule
