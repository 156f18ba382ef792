// Synchronous FIFO with valid/ready on both sides.
// Latency: a pushed entry is visible at the pop side in the next cycle (no fall-through).
// Handshakes: push when push_valid_i && push_ready_o; pop when pop_valid_o && pop_ready_i.
// flush_i empties the FIFO in one cycle and wins over a push in the same cycle.
module wh_fifo #(
    parameter  type         T        = logic                           [31:0],
    parameter  int unsigned Depth    = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_i,
    input  logic              flush_i,
    // Push side
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  T                  push_data_i,
    // Pop side
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output T                  pop_data_o,
    // Occupancy
    output logic [PtrWidth:0] count_o
);

  T                    data_q   [Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [  PtrWidth:0] count_q;
  logic                push;
  logic                pop;

  if (Depth < 2) begin : gen_depth_check
    $error("wh_fifo: Depth must be at least 2");
  end

  assign push_ready_o = (count_q != (PtrWidth + 1)'(Depth));
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = data_q[rd_ptr_q];
  assign count_o      = count_q;
  assign push         = push_valid_i && push_ready_o && !flush_i;
  assign pop          = pop_valid_o && pop_ready_i && !flush_i;

  function automatic logic [PtrWidth-1:0] ptr_inc(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Control state
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
      count_q <= count_q + (PtrWidth + 1)'(push) - (PtrWidth + 1)'(pop);
    end
  end

  // Datapath storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= push_data_i;
    end
  end

endmodule
