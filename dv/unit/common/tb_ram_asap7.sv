// Unit test of the ASAP7 RAM mappings and the macro models: one shape kept in flops, two of at
// most 4,096 bits on macros (one exact fit, one-port on a 1R1W macro; one of two columns) and
// four larger ones (several rows, several columns, a depth that is not a multiple of the macro
// depth).
module tb_ram_asap7;

  localparam int unsigned Cycles = 20000;

  logic clk;
  int   errors[7];

  tb_ram_asap7_harness #(
      .Width(143),
      .Depth(12)
  ) i_flops (
      .clk_i   (clk),
      .errors_o(errors[0])
  );
  tb_ram_asap7_harness #(
      .Width(64),
      .Depth(64)
  ) i_small_exact (
      .clk_i   (clk),
      .errors_o(errors[5])
  );
  tb_ram_asap7_harness #(
      .Width(58),
      .Depth(32)
  ) i_small_cols (
      .clk_i   (clk),
      .errors_o(errors[6])
  );
  tb_ram_asap7_harness #(
      .Width(100),
      .Depth(256)
  ) i_cols (
      .clk_i   (clk),
      .errors_o(errors[1])
  );
  tb_ram_asap7_harness #(
      .Width(40),
      .Depth(1000)
  ) i_rows (
      .clk_i   (clk),
      .errors_o(errors[2])
  );
  tb_ram_asap7_harness #(
      .Width(20),
      .Depth(512)
  ) i_narrow (
      .clk_i   (clk),
      .errors_o(errors[3])
  );
  tb_ram_asap7_harness #(
      .Width(256),
      .Depth(128)
  ) i_wide (
      .clk_i   (clk),
      .errors_o(errors[4])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int total;
    repeat (Cycles) @(posedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS common_ram_asap7 shapes 7");
      $finish;
    end else begin
      $display("FAIL common_ram_asap7 errors %0d", total);
      $fatal(1);
    end
  end

endmodule
