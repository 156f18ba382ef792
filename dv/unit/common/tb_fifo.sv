// Unit test of wh_fifo at three depths (2, 5, 8) with random push, pop and flush.
module tb_fifo;

  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst;
  int   errors[3];
  int   pops  [3];

  tb_fifo_harness #(
      .Depth(2),
      .Seed (11)
  ) i_depth2 (
      .clk_i   (clk),
      .rst_i   (rst),
      .errors_o(errors[0]),
      .pops_o  (pops[0])
  );
  tb_fifo_harness #(
      .Depth(5),
      .Seed (12)
  ) i_depth5 (
      .clk_i   (clk),
      .rst_i   (rst),
      .errors_o(errors[1]),
      .pops_o  (pops[1])
  );
  tb_fifo_harness #(
      .Depth(8),
      .Seed (13)
  ) i_depth8 (
      .clk_i   (clk),
      .rst_i   (rst),
      .errors_o(errors[2]),
      .pops_o  (pops[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int total_errors;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (Cycles) @(posedge clk);
    total_errors = errors[0] + errors[1] + errors[2];
    if (total_errors == 0 && pops[0] > 1000 && pops[1] > 1000 && pops[2] > 1000) begin
      $display("PASS common_fifo pops %0d %0d %0d", pops[0], pops[1], pops[2]);
      $finish;
    end else begin
      $display("FAIL common_fifo errors %0d pops %0d %0d %0d", total_errors, pops[0], pops[1],
               pops[2]);
      $fatal(1);
    end
  end

endmodule
