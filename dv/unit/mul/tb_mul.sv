// Unit bench of wh_mul: random and corner operands for MUL, MULH, MULHSU, MULHU and MULW,
// issued back to back or with gaps, with branch-mask kills, resolves and flush_all at random
// cycles. Each operation carries the mask of the checkpointed branches in flight (the
// bench's checkpoint pool, which reuses a checkpoint the cycle after its resolve or kill), so
// a bit the multiplier fails to clear on a resolve kills it wrongly when the checkpoint is
// reused. Expected results come from 128-bit SystemVerilog arithmetic on the operands as the
// M extension defines them; the result must appear two cycles after the operands, in order,
// with its mask current.
module tb_mul;
  import wh_pkg::*;
  import wh_exec_pkg::*;
  import tb_exec_ref_pkg::*;
  import tb_ckpt_pool_pkg::*;

  localparam int unsigned NumOps = 20000;
  localparam int unsigned Latency = 2;
  localparam int unsigned WatchdogCyc = NumOps * 4 + 1000;

  typedef struct {
    rob_id_t rob_id;
    br_mask_t mask;
    preg_t preg;
    xlen_t result;
    longint due;
  } expect_t;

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
  logic     out_valid;
  rob_id_t  out_rob_id;
  br_mask_t out_br_mask;
  logic     out_rd_valid;
  preg_t    out_rd_preg;
  xlen_t    out_result;

  wh_mul dut (
      .clk_i         (clk),
      .rst_i         (rst),
      .kill_i        (kill),
      .resolve_i     (resolve),
      .in_valid_i    (in_valid),
      .in_op_i       (in_op),
      .in_is_word_i  (in_is_word),
      .in_a_i        (in_a),
      .in_b_i        (in_b),
      .in_rob_id_i   (in_rob_id),
      .in_br_mask_i  (in_br_mask),
      .in_rd_valid_i (in_rd_valid),
      .in_rd_preg_i  (in_rd_preg),
      .out_valid_o   (out_valid),
      .out_rob_id_o  (out_rob_id),
      .out_br_mask_o (out_br_mask),
      .out_rd_valid_o(out_rd_valid),
      .out_rd_preg_o (out_rd_preg),
      .out_result_o  (out_result)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint      cycle;
  int          errors;
  int          checked;
  int          killed;
  int          resolved_held;  // resolves of a bit an operation in the multiplier holds
  expect_t     queue                                                                    [$];
  tb_ckpt_pool pool;

  always @(posedge clk) cycle <= cycle + 1;

  // The broadcast of this cycle: kills by mask or flush_all, then the resolved bits leave
  // every mask held.
  task automatic apply_kill(kill_t k);
    expect_t keep[$];
    foreach (queue[i]) begin
      if (k.flush_all || (queue[i].mask & k.kill_mask) != '0) begin
        killed++;
      end else begin
        if ((queue[i].mask & resolve) != '0) resolved_held++;
        queue[i].mask = queue[i].mask & ~resolve;
        keep.push_back(queue[i]);
      end
    end
    queue = keep;
  endtask

  // Output check, sampled at each rising edge (inputs change on the falling edge).
  always @(posedge clk) begin
    if (!rst && out_valid) begin
      if (queue.size() == 0) begin
        $display("ERROR cycle %0d: unexpected result rob %0h", cycle, out_rob_id);
        errors++;
      end else begin
        expect_t e;
        e = queue.pop_front();
        // The mask may still hold this cycle's resolved bits; the next holder clears them.
        if (e.due != cycle || e.rob_id != out_rob_id || e.result != out_result ||
            e.preg != out_rd_preg || !out_rd_valid ||
            (out_br_mask & ~resolve) != e.mask) begin
          $display(
              "ERROR cycle %0d: got rob %0h preg %0d %h mask %h, expected rob %0h preg %0d %h",
              cycle, out_rob_id, out_rd_preg, out_result, out_br_mask, e.rob_id, e.preg, e.result);
          $display("  mask %h due %0d", e.mask, e.due);
          errors++;
        end
        checked++;
      end
    end
    if (!rst && queue.size() > 0 && queue[0].due < cycle) begin
      $display("ERROR cycle %0d: result of rob %0h missing", cycle, queue[0].rob_id);
      errors++;
      void'(queue.pop_front());
    end
  end

  initial begin
    int unsigned seed;
    rob_id_t     next_rob;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    checked       = 0;
    killed        = 0;
    resolved_held = 0;
    pool          = new();
    cycle         = 0;
    next_rob      = '0;
    rst           = 1'b1;
    kill          = '0;
    resolve       = '0;
    in_valid      = 1'b0;
    in_op         = OP_MUL;
    in_is_word    = 1'b0;
    in_a          = '0;
    in_b          = '0;
    in_rob_id     = '0;
    in_br_mask    = '0;
    in_rd_valid   = 1'b0;
    in_rd_preg    = '0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int unsigned n = 0; n < NumOps; n++) begin
      @(negedge clk);
      // Drive this cycle's operation and kill, then model both.
      in_valid = ($urandom_range(9) < 8);
      unique case ($urandom_range(
          3
      ))
        0: in_op = OP_MUL;
        1: in_op = OP_MULH;
        2: in_op = OP_MULHSU;
        default: in_op = OP_MULHU;
      endcase
      in_is_word  = (in_op == OP_MUL) && $urandom_range(1);
      in_a        = pick_operand();
      in_b        = pick_operand();
      in_rob_id   = next_rob;
      in_br_mask  = pool.mask();
      in_rd_valid = 1'b1;
      in_rd_preg  = preg_t'($urandom);
      // This cycle's broadcast: a mispredict of a branch in flight, then a resolve of an
      // older one; flush_all now and then.
      kill        = '0;
      resolve     = '0;
      if ($urandom_range(29) == 0) kill.kill_mask = pool.kill_random(cycle);
      if ($urandom_range(2) == 0) resolve = pool.resolve_random(cycle);
      kill.flush_all = ($urandom_range(199) == 0);
      if (kill.flush_all) pool.flush(cycle);
      if (in_valid) begin
        queue.push_back('{in_rob_id, in_br_mask, in_rd_preg, ref_mul(in_op, in_is_word, in_a, in_b),
                        cycle + Latency});
        next_rob = next_rob + 1;
      end
      apply_kill(kill);
      // A new branch is renamed after this cycle's operation.
      if ($urandom_range(1) == 0) void'(pool.alloc(cycle));
      if (cycle > WatchdogCyc) begin
        $display("FAIL mul: watchdog");
        $finish;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    kill = '0;
    resolve = '0;
    repeat (Latency + 2) @(negedge clk);
    if (queue.size() != 0) begin
      $display("ERROR: %0d results missing at the end", queue.size());
      errors++;
    end
    if (errors == 0 && checked > NumOps / 2 && killed > 0 && resolved_held > 0) begin
      $display("PASS mul: %0d results checked, %0d killed, %0d held bits resolved, seed %0d",
               checked, killed, resolved_held, seed);
    end else begin
      $display("FAIL mul: %0d errors, %0d results checked, seed %0d", errors, checked, seed);
      $fatal(1);
    end
    $finish;
  end

endmodule
