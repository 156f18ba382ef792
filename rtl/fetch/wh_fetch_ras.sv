// Return address stack as a linked stack: RasEntries slots, each holding a return address and
// the slot below it. A push writes the next slot in allocation order and links it to the top;
// a pop moves the top to its link and writes nothing. So a wrong path never overwrites an
// entry that an older block's stack still uses (until RasEntries pushes wrap around), and a
// repair only restores the top and allocation pointers kept in the FTQ.
// Timing: top_o/top_valid_o show the current top. In one cycle either a repair (pointers from
// the FTQ, then the redirecting instruction's own push or pop) or a speculative push or pop
// from the P1 prediction takes effect at the clock edge; tos_next_o/alloc_next_o are the
// pointers after it. A slot never written is not used for prediction, and a pop at such a slot
// leaves the top where it is.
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
    input  ras_ptr_t repair_tos_i,
    input  ras_ptr_t repair_alloc_i,
    input  logic     repair_push_i,
    input  logic     repair_pop_i,
    input  xlen_t    repair_addr_i,
    // Top of stack and pointers after this cycle
    output xlen_t    top_o,
    output logic     top_valid_o,
    output ras_ptr_t tos_next_o,
    output ras_ptr_t alloc_next_o
);

  xlen_t                     addr_q     [RasEntries];
  ras_ptr_t                  link_q     [RasEntries];
  logic     [RasEntries-1:0] written_q;
  ras_ptr_t                  tos_q;
  ras_ptr_t                  alloc_q;
  ras_ptr_t                  base_tos;
  ras_ptr_t                  base_alloc;
  ras_ptr_t                  tos_d;
  ras_ptr_t                  alloc_d;
  logic                      do_push;
  logic                      do_pop;
  xlen_t                     wr_addr;

  if ((RasEntries & (RasEntries - 1)) != 0) begin : gen_size_check
    $error("wh_fetch_ras: RasEntries must be a power of two");
  end

  assign base_tos   = repair_i ? repair_tos_i : tos_q;
  assign base_alloc = repair_i ? repair_alloc_i : alloc_q;
  assign do_push    = repair_i ? repair_push_i : push_i;
  assign do_pop     = repair_i ? repair_pop_i : pop_i;
  assign wr_addr    = repair_i ? repair_addr_i : push_addr_i;

  always_comb begin
    tos_d   = base_tos;
    alloc_d = base_alloc;
    if (do_push) begin
      tos_d   = base_alloc;
      alloc_d = base_alloc + 1'b1;
    end else if (do_pop && written_q[base_tos]) begin
      tos_d = link_q[base_tos];
    end
  end

  assign tos_next_o   = tos_d;
  assign alloc_next_o = alloc_d;
  assign top_o        = addr_q[tos_q];
  assign top_valid_o  = written_q[tos_q];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tos_q     <= '0;
      alloc_q   <= '0;
      written_q <= '0;
    end else begin
      tos_q   <= tos_d;
      alloc_q <= alloc_d;
      if (do_push) begin
        written_q[base_alloc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      addr_q[base_alloc] <= wr_addr;
      link_q[base_alloc] <= base_tos;
    end
  end

endmodule
