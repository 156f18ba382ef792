// Unit test of wh_age_matrix (N = 8): random allocations and requests against a list of the
// entries in allocation order (oldest first). An allocated entry moves to the end of the
// list; entries allocated together enter in index order.
module tb_age_matrix;

  localparam int unsigned N = 8;
  localparam int unsigned Cycles = 20000;

  logic                clk;
  logic                rst;
  logic        [N-1:0] alloc;
  logic        [N-1:0] req;
  logic        [N-1:0] oldest;
  int unsigned         order_q [$];
  int unsigned         errors;
  int unsigned         selects;

  wh_age_matrix #(
      .N(N)
  ) dut (
      .clk_i   (clk),
      .rst_i   (rst),
      .alloc_i (alloc),
      .req_i   (req),
      .oldest_o(oldest)
  );

  function automatic logic [N-1:0] model_oldest(logic [N-1:0] r);
    foreach (order_q[k]) begin
      if (r[order_q[k]]) begin
        return N'(1) << order_q[k];
      end
    end
    return '0;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(negedge clk) begin
    for (int unsigned i = 0; i < N; i++) begin
      alloc[i] <= ($urandom_range(99) < 12);
      req[i]   <= ($urandom_range(99) < 30);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      order_q.delete();
      for (int unsigned i = 0; i < N; i++) order_q.push_back(i);
    end else begin
      if (oldest != model_oldest(req)) begin
        $display("tb_age_matrix: req %b oldest %b, expected %b", req, oldest, model_oldest(req));
        errors++;
      end
      if (|req) selects++;
      for (int unsigned i = 0; i < N; i++) begin
        if (alloc[i]) begin
          foreach (order_q[k]) begin
            if (order_q[k] == i) begin
              order_q.delete(k);
              break;
            end
          end
          order_q.push_back(i);
        end
      end
    end
  end

  initial begin
    errors  = 0;
    selects = 0;
    alloc   = '0;
    req     = '0;
    rst     = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (Cycles) @(posedge clk);
    if (errors == 0 && selects > Cycles / 2) begin
      $display("PASS common_age_matrix selects %0d", selects);
      $finish;
    end else begin
      $display("FAIL common_age_matrix errors %0d selects %0d", errors, selects);
      $fatal(1);
    end
  end

endmodule
