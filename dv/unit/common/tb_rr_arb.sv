// Unit test of wh_rr_arb (N = 5): random requests and accepts against a pointer model. The
// model grants the first requester at or after its pointer and moves the pointer past the
// granted requester on an accepted grant. Also checks that no requester that keeps requesting
// waits for more than N accepted grants.
module tb_rr_arb;

  localparam int unsigned N = 5;
  localparam int unsigned Cycles = 20000;

  logic                clk;
  logic                rst;
  logic        [N-1:0] req;
  logic        [N-1:0] gnt;
  logic                advance;
  logic        [N-1:0] accepted;  // grant accepted at the last rising edge
  int unsigned         ptr;
  int unsigned         waits                                               [N];
  int unsigned         errors;
  int unsigned         grants;

  wh_rr_arb #(
      .N(N)
  ) dut (
      .clk_i    (clk),
      .rst_i    (rst),
      .req_i    (req),
      .gnt_o    (gnt),
      .advance_i(advance)
  );

  function automatic logic [N-1:0] model_grant(logic [N-1:0] r, int unsigned p);
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i;
      i = (p + k) % N;
      if (r[i]) begin
        return N'(1) << i;
      end
    end
    return '0;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    // Requesters keep requesting until granted most of the time, as real clients do.
    for (int unsigned i = 0; i < N; i++) begin
      if (!req[i] || accepted[i]) begin
        req[i] <= ($urandom_range(99) < 40);
      end
    end
    advance <= ($urandom_range(99) < 70);
  end

  always @(posedge clk) begin
    if (rst) begin
      ptr = 0;
      foreach (waits[i]) waits[i] = 0;
    end else begin
      accepted <= advance ? gnt : '0;
      if (gnt != model_grant(req, ptr)) begin
        $display("tb_rr_arb: req %b ptr %0d grant %b, expected %b", req, ptr, gnt, model_grant(
                 req, ptr));
        errors++;
      end
      if (advance && (|req)) begin
        grants++;
        for (int unsigned i = 0; i < N; i++) begin
          if (gnt[i]) begin
            ptr = (i + 1) % N;
            waits[i] = 0;
          end else if (req[i]) begin
            waits[i]++;
            if (waits[i] > N - 1) begin
              $display("tb_rr_arb: requester %0d passed over %0d times", i, waits[i]);
              errors++;
            end
          end
        end
      end
    end
  end

  initial begin
    errors   = 0;
    grants   = 0;
    req      = '0;
    advance  = 1'b0;
    accepted = '0;
    rst      = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (Cycles) @(posedge clk);
    if (errors == 0 && grants > Cycles / 4) begin
      $display("PASS common_rr_arb grants %0d", grants);
      $finish;
    end else begin
      $display("FAIL common_rr_arb errors %0d grants %0d", errors, grants);
      $fatal(1);
    end
  end

endmodule
