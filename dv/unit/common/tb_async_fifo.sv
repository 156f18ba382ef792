// Unit test of wh_async_fifo at unrelated clock ratios: 250 MHz to 400 MHz, 400 MHz to
// 250 MHz, two nearly equal clocks, and a 3:1 ratio each way, with random valid and ready,
// then streaming throughput.
module tb_async_fifo;

  localparam int unsigned NumRatios = 5;
  localparam longint WatchdogPs = 200_000_000;

  logic [NumRatios-1:0] done;
  int                   errors[NumRatios];

  tb_async_fifo_harness #(
      .Depth (8),
      .WrHalf(2000),
      .RdHalf(1250)
  ) i_sys_to_core (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );
  tb_async_fifo_harness #(
      .Depth (8),
      .WrHalf(1250),
      .RdHalf(2000)
  ) i_core_to_sys (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );
  tb_async_fifo_harness #(
      .Depth (8),
      .WrHalf(1250),
      .RdHalf(1283)
  ) i_near_equal (
      .done_o  (done[2]),
      .errors_o(errors[2])
  );
  tb_async_fifo_harness #(
      .Depth (16),
      .WrHalf(3750),
      .RdHalf(1237)
  ) i_slow_to_fast (
      .done_o  (done[3]),
      .errors_o(errors[3])
  );
  tb_async_fifo_harness #(
      .Depth (4),
      .WrHalf(1237),
      .RdHalf(3750)
  ) i_fast_to_slow (
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  initial begin
    int total_errors;
    fork
      wait (&done);
      #(WatchdogPs * 1ps);
    join_any
    #10ns;
    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    if (&done && total_errors == 0) begin
      $display("PASS common_async_fifo ratios %0d", NumRatios);
      $finish;
    end else begin
      $display("FAIL common_async_fifo done %b errors %0d", done, total_errors);
      $fatal(1);
    end
  end

endmodule
