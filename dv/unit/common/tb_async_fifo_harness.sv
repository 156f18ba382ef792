// Drives one wh_async_fifo between two unrelated clocks (half periods WrHalf and RdHalf, in
// picoseconds). Phase one: random valid and ready, RandomItems transfers, each checked in
// order. Phase two: valid and ready held high, StreamItems transfers; the transfers per cycle
// of the slower clock are measured and must be at least 0.95.
module tb_async_fifo_harness #(
    parameter int unsigned Depth       = 8,
    parameter int unsigned WrHalf      = 2000,
    parameter int unsigned RdHalf      = 1250,
    parameter int unsigned RandomItems = 3000,
    parameter int unsigned StreamItems = 2000
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned TotalItems = RandomItems + StreamItems;

  logic               wr_clk;
  logic               rd_clk;
  logic               wr_rst;
  logic               rd_rst;
  logic               wr_valid;
  logic               wr_ready;
  logic        [31:0] wr_data;
  logic               rd_valid;
  logic               rd_ready;
  logic        [31:0] rd_data;
  int unsigned        pushed;
  int unsigned        popped;
  int unsigned        errors;
  longint             stream_start_ps;
  longint             stream_end_ps;

  wh_async_fifo #(
      .T    (logic [31:0]),
      .Depth(Depth)
  ) dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_i  (wr_rst),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk),
      .rd_rst_i  (rd_rst),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  initial begin
    wr_clk = 1'b0;
    #(WrHalf / 3);
    forever #(WrHalf * 1ps) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    forever #(RdHalf * 1ps) rd_clk = !rd_clk;
  end

  initial begin
    wr_rst = 1'b1;
    rd_rst = 1'b1;
    fork
      repeat (4) @(posedge wr_clk);
      repeat (4) @(posedge rd_clk);
    join
    @(posedge wr_clk);
    wr_rst <= 1'b0;
    @(posedge rd_clk);
    rd_rst <= 1'b0;
  end

  // Write side: the value written is the item number, so order and loss are both visible.
  initial begin
    pushed   = 0;
    wr_valid = 1'b0;
    wr_data  = '0;
  end

  always @(posedge wr_clk) begin
    if (!wr_rst) begin
      if (wr_valid && wr_ready) begin
        pushed = pushed + 1;
      end
      wr_data  <= pushed;
      wr_valid <= (pushed < TotalItems) && ((pushed >= RandomItems) || ($urandom_range(99) < 50));
    end
  end

  // Read side
  initial begin
    popped          = 0;
    errors          = 0;
    rd_ready        = 1'b0;
    done_o          = 1'b0;
    stream_start_ps = 0;
    stream_end_ps   = 0;
  end

  always @(posedge rd_clk) begin
    if (!rd_rst) begin
      if (rd_valid && rd_ready) begin
        if (rd_data != popped) begin
          $display("tb_async_fifo %0d/%0d: read %0d, expected %0d", WrHalf, RdHalf, rd_data,
                   popped);
          errors = errors + 1;
        end
        popped = popped + 1;
        if (popped == RandomItems + Depth) begin
          stream_start_ps = $time / 1ps;
        end
        if (popped == TotalItems) begin
          stream_end_ps = $time / 1ps;
          done_o <= 1'b1;
        end
      end
      rd_ready <= (popped >= RandomItems) || ($urandom_range(99) < 50);
    end
  end

  // Streaming rate in transfers per cycle of the slower clock, checked when done.
  always @(posedge done_o) begin
    longint slow_period_ps;
    real    rate;
    slow_period_ps = 2 * ((WrHalf > RdHalf) ? WrHalf : RdHalf);
    rate = real'(TotalItems - RandomItems - Depth) * real'(slow_period_ps) /
           real'(stream_end_ps - stream_start_ps);
    $display("tb_async_fifo %0d/%0d ps: %0.3f transfers per slower-clock cycle", WrHalf, RdHalf,
             rate);
    if (rate < 0.95) begin
      $display("tb_async_fifo %0d/%0d: streaming rate %0.3f below 0.95", WrHalf, RdHalf, rate);
      errors = errors + 1;
    end
  end

  assign errors_o = errors;

endmodule
