// Return address stack: RasEntries return addresses in a circular buffer with a top pointer
// and a written bit per entry (an entry never written is not used for prediction).
// Timing: top_o/top_valid_o show the current top. In one cycle either a repair or a
// speculative push or pop from the P1 prediction takes effect at the clock edge; ptr_next_o
// and top_next_o are the pointer and top entry after it, which the FTQ keeps per block. A
// repair restores the pointer and the top entry saved for the block (a wrong path may have
// popped and pushed over it), then applies the redirecting instruction's own push or pop.
module wh_fetch_ras
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_i,
    // Speculative update from the prediction
    input  logic     push_i,
    input  logic     pop_i,
    input  xlen_t    push_addr_i,
    // Repair on a redirect (wins over the speculative update)
    input  logic     repair_i,
    input  ras_ptr_t repair_ptr_i,
    input  logic     repair_push_i,
    input  logic     repair_pop_i,
    input  xlen_t    repair_addr_i,
    input  xlen_t    repair_top_i,
    input  logic     repair_top_valid_i,
    // Top of stack
    output xlen_t    top_o,
    output logic     top_valid_o,
    output ras_ptr_t ptr_next_o,
    output xlen_t    top_next_o,
    output logic     top_next_valid_o
);

  xlen_t                     stack_q   [RasEntries];
  logic     [RasEntries-1:0] written_q;
  ras_ptr_t                  ptr_q;
  ras_ptr_t                  ptr_d;
  ras_ptr_t                  base_ptr;
  logic                      do_push;
  logic                      do_pop;
  xlen_t                     wr_addr;

  if ((RasEntries & (RasEntries - 1)) != 0) begin : gen_size_check
    $error("wh_fetch_ras: RasEntries must be a power of two");
  end

  assign base_ptr = repair_i ? repair_ptr_i : ptr_q;
  assign do_push  = repair_i ? repair_push_i : push_i;
  assign do_pop   = repair_i ? repair_pop_i : pop_i;
  assign wr_addr  = repair_i ? repair_addr_i : push_addr_i;

  always_comb begin
    ptr_d = base_ptr;
    if (do_push) begin
      ptr_d = base_ptr + 1'b1;
    end else if (do_pop) begin
      ptr_d = base_ptr - 1'b1;
    end
  end

  assign ptr_next_o = ptr_d;
  // The top after this cycle: the pushed address, the restored entry, or the stored one.
  always_comb begin
    if (do_push) begin
      top_next_o       = wr_addr;
      top_next_valid_o = 1'b1;
    end else if (repair_i && (ptr_d == repair_ptr_i)) begin
      top_next_o       = repair_top_i;
      top_next_valid_o = repair_top_valid_i;
    end else begin
      top_next_o       = stack_q[ptr_d];
      top_next_valid_o = written_q[ptr_d];
    end
  end
  assign top_o       = stack_q[ptr_q];
  assign top_valid_o = written_q[ptr_q];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ptr_q     <= '0;
      written_q <= '0;
    end else begin
      ptr_q <= ptr_d;
      if (repair_i) begin
        written_q[repair_ptr_i] <= repair_top_valid_i;
      end
      if (do_push) begin
        written_q[ptr_d] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (repair_i) begin
      stack_q[repair_ptr_i] <= repair_top_i;
    end
    if (do_push) begin
      stack_q[ptr_d] <= wr_addr;
    end
  end

endmodule
