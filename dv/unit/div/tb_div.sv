// Unit bench of wh_div: DIV, DIVU, REM, REMU and the word forms on random and corner operands
// (zero, one, minus one, the most negative and most positive values, powers of two), with a
// random result backpressure, br_kill and flush_all while busy, and back-to-back operations.
// Expected results come from SystemVerilog integer division with the M extension's rules
// for division by zero and signed overflow. The bench also checks the latency bound and that
// small dividends finish early.
module tb_div;
  import wh_pkg::*;
  import wh_exec_pkg::*;
  import tb_exec_ref_pkg::*;

  localparam int unsigned NumOps = 4000;
  localparam longint Watchdog = NumOps * 120;

  logic    clk;
  logic    rst;
  kill_t   kill;
  logic    in_valid;
  op_e     in_op;
  logic    in_is_word;
  xlen_t   in_a;
  xlen_t   in_b;
  rob_id_t in_rob_id;
  logic    in_rd_valid;
  preg_t   in_rd_preg;
  logic    busy;
  logic    done_valid;
  logic    done_ready;
  rob_id_t done_rob_id;
  logic    done_rd_valid;
  preg_t   done_rd_preg;
  xlen_t   done_result;

  wh_div dut (
      .clk_i          (clk),
      .rst_i          (rst),
      .kill_i         (kill),
      .in_valid_i     (in_valid),
      .in_op_i        (in_op),
      .in_is_word_i   (in_is_word),
      .in_a_i         (in_a),
      .in_b_i         (in_b),
      .in_rob_id_i    (in_rob_id),
      .in_rd_valid_i  (in_rd_valid),
      .in_rd_preg_i   (in_rd_preg),
      .busy_o         (busy),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_rob_id_o  (done_rob_id),
      .done_rd_valid_o(done_rd_valid),
      .done_rd_preg_o (done_rd_preg),
      .done_result_o  (done_result)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;



  // Latency from the drive cycle to the first cycle the result is offered: capture, magnitude,
  // normalisation, sign fix and offer take EarlyLatency cycles, plus one per quotient bit.
  localparam int unsigned EarlyLatency = 4;

  function automatic longint latency_bound(op_e op, logic is_word, xlen_t a, xlen_t b);
    logic            signed_op;
    longint unsigned ma;
    longint unsigned mb;
    int              bits;
    signed_op = (op == OP_DIV) || (op == OP_REM);
    if (is_word) begin
      a = signed_op ? {{32{a[31]}}, a[31:0]} : {32'b0, a[31:0]};
      b = signed_op ? {{32{b[31]}}, b[31:0]} : {32'b0, b[31:0]};
    end
    ma = (signed_op && a[63]) ? -a : a;
    mb = (signed_op && b[63]) ? -b : b;
    if (mb == 0 || mb > ma) return EarlyLatency;
    bits = 0;
    for (int i = 0; i < 64; i++) if (ma[i]) bits = i + 1;
    return EarlyLatency + bits;
  endfunction

  int      errors;
  int      checked;
  int      killed;
  int      early;
  logic    pending;
  xlen_t   exp_result;
  rob_id_t exp_rob;
  preg_t   exp_preg;
  longint  start_cycle;
  longint  exp_max_latency;

  // Result check, sampled at each rising edge. The latency bound applies to the first cycle
  // the result is offered.
  logic    was_valid;

  always @(posedge clk) begin
    was_valid <= done_valid;
    if (!rst) begin
      if (done_valid) begin
        if (!pending) begin
          $display("ERROR cycle %0d: unexpected result", cycle);
          errors++;
        end else if (done_rob_id != exp_rob || done_result != exp_result ||
                     done_rd_preg != exp_preg || !done_rd_valid) begin
          $display("ERROR cycle %0d: rob %0h result %h, expected rob %0h %h", cycle, done_rob_id,
                   done_result, exp_rob, exp_result);
          errors++;
        end
        if (pending && !was_valid && cycle - start_cycle > exp_max_latency) begin
          $display("ERROR cycle %0d: latency %0d above %0d", cycle, cycle - start_cycle,
                   exp_max_latency);
          errors++;
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    rob_id_t     next_rob;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    killed = 0;
    early = 0;
    pending = 1'b0;
    cycle = 0;
    next_rob = '0;
    rst = 1'b1;
    kill = '0;
    in_valid = 1'b0;
    in_op = OP_DIV;
    in_is_word = 1'b0;
    in_a = '0;
    in_b = '0;
    in_rob_id = '0;
    in_rd_valid = 1'b1;
    in_rd_preg = '0;
    done_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int unsigned n = 0; n < NumOps; n++) begin
      logic kill_it;
      int   kill_at;
      // Issue in the first cycle the divider is idle (back to back when ready).
      @(negedge clk);
      while (busy) @(negedge clk);
      unique case ($urandom_range(
          3
      ))
        0: in_op = OP_DIV;
        1: in_op = OP_DIVU;
        2: in_op = OP_REM;
        default: in_op = OP_REMU;
      endcase
      in_is_word      = $urandom_range(1);
      in_a            = pick_operand();
      in_b            = pick_operand();
      in_rob_id       = next_rob;
      in_rd_preg      = preg_t'($urandom);
      in_valid        = 1'b1;
      pending         = 1'b1;
      exp_result      = ref_div(in_op, in_is_word, in_a, in_b);
      exp_rob         = next_rob;
      exp_preg        = in_rd_preg;
      start_cycle     = cycle;
      // The loop runs once per significant bit of the dividend's magnitude; a dividend below
      // the divisor or a zero divisor skips it.
      exp_max_latency = latency_bound(in_op, in_is_word, in_a, in_b);
      next_rob        = next_rob + 1;
      kill_it         = ($urandom_range(9) == 0);
      kill_at         = $urandom_range(40);
      @(negedge clk);
      in_valid = 1'b0;
      // Wait for the accepted result or kill the operation on the way. The result is
      // accepted in a random three of four cycles.
      for (int c = 0;; c++) begin
        done_ready = ($urandom_range(3) != 0);
        if (kill_it && c == kill_at) begin
          kill = '0;
          if ($urandom_range(1)) kill.flush_all = 1'b1;
          else begin
            kill.br_kill   = 1'b1;
            kill.br_rob_id = exp_rob - 1;
          end
          @(negedge clk);
          kill = '0;
          done_ready = 1'b0;
          pending = 1'b0;
          killed++;
          if (busy) begin
            $display("ERROR cycle %0d: divider busy after kill", cycle);
            errors++;
          end
          break;
        end
        if (done_valid && done_ready) begin
          checked++;
          if (cycle - start_cycle < 12) early++;
          @(negedge clk);
          done_ready = 1'b0;
          pending = 1'b0;
          break;
        end
        @(negedge clk);
        if (cycle > Watchdog) begin
          $display("FAIL div: watchdog");
          $fatal(1);
        end
      end
      // A kill of an older branch must leave the operation alone.
      if ($urandom_range(19) == 0) begin
        kill.br_kill   = 1'b1;
        kill.br_rob_id = next_rob;
        @(negedge clk);
        kill = '0;
      end
    end
    if (errors == 0 && checked > NumOps / 2 && early > 0) begin
      $display("PASS div: %0d results checked, %0d early, %0d killed, seed %0d", checked, early,
               killed, seed);
    end else begin
      $display("FAIL div: %0d errors, %0d checked, %0d early, seed %0d", errors, checked, early,
               seed);
      $fatal(1);
    end
    $finish;
  end

endmodule
