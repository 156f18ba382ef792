// Unit bench of wh_div: DIV, DIVU, REM, REMU and the word forms on random and corner operands
// (zero, one, minus one, the most negative and most positive values, powers of two), with a
// random result backpressure, back-to-back operations, and the branch broadcasts while busy:
// a kill by a bit of the operation's mask or flush_all (the operation is dropped), resolves
// of its bits, and kills of younger branches, whose checkpoints the bench's pool reuses the
// cycle after a resolve (a bit the divider fails to clear then kills it wrongly).
// Expected results come from SystemVerilog integer division with the M extension's rules
// for division by zero and signed overflow. The bench also checks the latency bound and that
// small dividends finish early.
module tb_div;
  import wh_pkg::*;
  import wh_exec_pkg::*;
  import tb_exec_ref_pkg::*;
  import tb_ckpt_pool_pkg::*;

  localparam int unsigned NumOps = 4000;
  localparam longint Watchdog = NumOps * 120;

  logic     clk;
  logic     rst;
  kill_t    kill;
  br_mask_t resolve;  // resolve mask of this cycle's broadcast
  logic     in_valid;
  op_e      in_op;
  logic     in_is_word;
  xlen_t    in_a;
  xlen_t    in_b;
  rob_id_t  in_rob_id;
  br_mask_t in_br_mask;
  logic     in_rd_valid;
  preg_t    in_rd_preg;
  logic     busy;
  logic     done_valid;
  logic     done_ready;
  rob_id_t  done_rob_id;
  br_mask_t done_br_mask;
  logic     done_rd_valid;
  preg_t    done_rd_preg;
  xlen_t    done_result;

  wh_div dut (
      .clk_i          (clk),
      .rst_i          (rst),
      .kill_i         (kill),
      .resolve_i      (resolve),
      .in_valid_i     (in_valid),
      .in_op_i        (in_op),
      .in_is_word_i   (in_is_word),
      .in_a_i         (in_a),
      .in_b_i         (in_b),
      .in_rob_id_i    (in_rob_id),
      .in_br_mask_i   (in_br_mask),
      .in_rd_valid_i  (in_rd_valid),
      .in_rd_preg_i   (in_rd_preg),
      .busy_o         (busy),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_rob_id_o  (done_rob_id),
      .done_br_mask_o (done_br_mask),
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

  int          errors;
  int          checked;
  int          killed;
  int          early;
  logic        pending;
  xlen_t       exp_result;
  rob_id_t     exp_rob;
  br_mask_t    exp_mask;  // the operation's mask after this cycle's resolves
  br_mask_t    orig_mask;  // its mask at capture
  preg_t       exp_preg;
  int          resolved_held;  // resolves of a bit of the busy operation
  int          younger_kills;  // kills of a younger branch while busy
  int          reuse_kills;  // ... whose checkpoint the operation held before its resolve
  tb_ckpt_pool pool;
  longint      start_cycle;
  longint      exp_max_latency;

  // Result check, sampled at each rising edge. The latency bound applies to the first cycle
  // the result is offered.
  logic        was_valid;

  always @(posedge clk) begin
    was_valid <= done_valid;
    if (!rst) begin
      if (done_valid) begin
        if (!pending) begin
          $display("ERROR cycle %0d: unexpected result", cycle);
          errors++;
        end else if (done_rob_id != exp_rob || done_result != exp_result ||
                     done_rd_preg != exp_preg || !done_rd_valid ||
                     (done_br_mask & ~resolve) != exp_mask) begin
          $display("ERROR cycle %0d: rob %0h result %h mask %h, expected rob %0h %h mask %h",
                   cycle, done_rob_id, done_result, done_br_mask, exp_rob, exp_result, exp_mask);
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
    resolved_held = 0;
    younger_kills = 0;
    reuse_kills = 0;
    pool = new();
    pending = 1'b0;
    cycle = 0;
    next_rob = '0;
    rst = 1'b1;
    kill = '0;
    resolve = '0;
    in_valid = 1'b0;
    in_op = OP_DIV;
    in_is_word = 1'b0;
    in_a = '0;
    in_b = '0;
    in_rob_id = '0;
    in_br_mask = '0;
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
      in_is_word = $urandom_range(1);
      in_a       = pick_operand();
      in_b       = pick_operand();
      in_rob_id  = next_rob;
      // One to all checkpoints held by older branches.
      while (pool.active.size() == 0 || (!pool.full(
          cycle
      ) && $urandom_range(
          1
      ) == 0)) begin
        if (pool.alloc(cycle) < 0) break;
      end
      in_br_mask      = pool.mask();
      exp_mask        = in_br_mask;
      orig_mask       = in_br_mask;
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
      // accepted in a random three of four cycles. In every cycle a branch may resolve, a
      // younger branch may be killed and a new (younger) one renamed.
      for (int c = 0;; c++) begin
        int older;
        done_ready = ($urandom_range(3) != 0);
        kill = '0;
        resolve = '0;
        older = 0;
        foreach (pool.active[a]) older += exp_mask[pool.active[a]];
        if (kill_it && c == kill_at) begin
          if ($urandom_range(1) || exp_mask == '0) begin
            kill.flush_all = 1'b1;
            pool.flush(cycle);
          end else begin
            kill.kill_mask = pool.kill_at($urandom_range(older - 1), cycle);
          end
          @(negedge clk);
          kill = '0;
          resolve = '0;
          done_ready = 1'b0;
          pending = 1'b0;
          killed++;
          if (busy) begin
            $display("ERROR cycle %0d: divider busy after kill", cycle);
            errors++;
          end
          break;
        end
        if (older < pool.active.size() && $urandom_range(9) == 0) begin
          kill.kill_mask = pool.kill_at($urandom_range(pool.active.size() - 1, older), cycle);
          younger_kills++;
          if ((kill.kill_mask & orig_mask) != '0) reuse_kills++;
        end
        if ($urandom_range(5) == 0) begin
          resolve = pool.resolve_random(cycle);
          if ((resolve & exp_mask) != '0) resolved_held++;
          exp_mask = exp_mask & ~resolve;
        end
        if (done_valid && done_ready) begin
          checked++;
          if (cycle - start_cycle < 12) early++;
          @(negedge clk);
          kill = '0;
          resolve = '0;
          done_ready = 1'b0;
          pending = 1'b0;
          break;
        end
        @(negedge clk);
        if (!pool.full(cycle) && $urandom_range(2) == 0) void'(pool.alloc(cycle));
        if (cycle > Watchdog) begin
          $display("FAIL div: watchdog");
          $fatal(1);
        end
      end
      // Now and then the branches in flight resolve before the next divide.
      if ($urandom_range(3) == 0) pool.flush(cycle);
    end
    if (errors == 0 && checked > NumOps / 2 && early > 0 && resolved_held > 0 &&
        reuse_kills > 0) begin
      $display("PASS div: %0d results checked, %0d early, %0d killed, seed %0d", checked, early,
               killed, seed);
      $display("  %0d held bits resolved, %0d younger kills, %0d of a reused checkpoint",
               resolved_held, younger_kills, reuse_kills);
    end else begin
      $display("FAIL div: %0d errors, %0d checked, %0d early, seed %0d", errors, checked, early,
               seed);
      $fatal(1);
    end
    $finish;
  end

endmodule
