// Ready bit and wake tag of every physical register, in flops.
// Ready: cleared when the register is allocated; set by every wakeup bus (tag broadcast) and
// by the retirement of the instruction that writes it (a pair's head is never broadcast, so
// its register becomes ready at its retirement). A clear wins over a set in the same cycle:
// a register being allocated is free, so a set for it is stale.
// Wake tag: the tag a reader of the register waits on, written at allocation (the register
// itself, or the pair's tag for a pair's head). Outputs are the flop contents; updates take
// effect next cycle. Registers 0..31 hold the reset mapping: ready, wake tag = themselves.
module wh_busy_table
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned NumWakeups = 7
) (
    input  logic                      clk_i,
    input  logic                      rst_i,
    // Allocation
    input  logic    [DecodeWidth-1:0] alloc_valid_i,
    input  preg_t   [DecodeWidth-1:0] alloc_preg_i,
    input  preg_t   [DecodeWidth-1:0] alloc_wake_tag_i,
    // Sets
    input  wakeup_t [ NumWakeups-1:0] wakeup_i,
    input  logic    [CommitWidth-1:0] commit_valid_i,
    input  preg_t   [CommitWidth-1:0] commit_preg_i,
    // State
    output logic    [   PhysRegs-1:0] ready_o,
    output preg_t   [   PhysRegs-1:0] wake_tag_o
);

  logic  [PhysRegs-1:0] ready_q;
  logic  [PhysRegs-1:0] ready_d;
  preg_t [PhysRegs-1:0] wake_tag_q;
  preg_t [PhysRegs-1:0] wake_tag_d;

  assign ready_o    = ready_q;
  assign wake_tag_o = wake_tag_q;

  always_comb begin
    ready_d = ready_q;
    for (int w = 0; w < NumWakeups; w++) begin
      if (wakeup_i[w].valid) begin
        ready_d[wakeup_i[w].tag] = 1'b1;
      end
    end
    for (int k = 0; k < CommitWidth; k++) begin
      if (commit_valid_i[k]) begin
        ready_d[commit_preg_i[k]] = 1'b1;
      end
    end
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j]) begin
        ready_d[alloc_preg_i[j]] = 1'b0;
      end
    end
    ready_d[0] = 1'b1;
  end

  always_comb begin
    wake_tag_d = wake_tag_q;
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j]) begin
        wake_tag_d[alloc_preg_i[j]] = alloc_wake_tag_i[j];
      end
    end
  end

  // Physical register 0 (x0) is always ready and never allocated.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ready_q <= '1;
    end else begin
      ready_q <= ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int p = 0; p < PhysRegs; p++) begin
        wake_tag_q[p] <= preg_t'(p);
      end
    end else begin
      wake_tag_q <= wake_tag_d;
    end
  end

endmodule
