// Drives one wh_fifo with random push, pop and flush and checks it against a queue model:
// data order, ready exactly when the model holds fewer than Depth entries, valid exactly when
// it holds one or more, and the occupancy output.
module tb_fifo_harness #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Seed  = 1
) (
    input  logic clk_i,
    input  logic rst_i,
    output int   errors_o,
    output int   pops_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic              push_valid;
  logic              push_ready;
  logic [      15:0] push_data;
  logic              pop_valid;
  logic              pop_ready;
  logic [      15:0] pop_data;
  logic              flush;
  logic [PtrWidth:0] count;
  logic [      15:0] model_q    [$];
  logic [      15:0] next_data;
  int                errors;
  int                pops;

  wh_fifo #(
      .T    (logic [15:0]),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  initial begin
    void'($urandom(Seed));
    errors     = 0;
    pops       = 0;
    next_data  = 16'h0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    flush      = 1'b0;
    push_data  = '0;
  end

  // Stimulus changes after the falling edge; the checks sample before the rising edge.
  always @(negedge clk_i) begin
    push_valid <= ($urandom_range(99) < 60);
    pop_ready  <= ($urandom_range(99) < 55);
    flush      <= ($urandom_range(999) < 5);
    push_data  <= next_data;
  end

  always @(posedge clk_i) begin
    if (rst_i) begin
      model_q.delete();
    end else begin
      if (push_ready != (model_q.size() < Depth)) begin
        $display("tb_fifo Depth %0d: push_ready %0b with %0d entries", Depth, push_ready,
                 model_q.size());
        errors++;
      end
      if (pop_valid != (model_q.size() > 0)) begin
        $display("tb_fifo Depth %0d: pop_valid %0b with %0d entries", Depth, pop_valid,
                 model_q.size());
        errors++;
      end
      if (count != (PtrWidth + 1)'(model_q.size())) begin
        $display("tb_fifo Depth %0d: count %0d, model %0d", Depth, count, model_q.size());
        errors++;
      end
      if (flush) begin
        model_q.delete();
      end else begin
        if (pop_valid && pop_ready && (model_q.size() > 0)) begin
          if (pop_data != model_q[0]) begin
            $display("tb_fifo Depth %0d: popped %h, expected %h", Depth, pop_data, model_q[0]);
            errors++;
          end
          void'(model_q.pop_front());
          pops++;
        end
        if (push_valid && push_ready) begin
          model_q.push_back(push_data);
          next_data <= next_data + 16'd1;
        end
      end
    end
  end

  assign errors_o = errors;
  assign pops_o   = pops;

endmodule
