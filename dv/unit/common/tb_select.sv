// Unit test of wh_prio_enc and wh_onehot_mux (N = 6): every request pattern is encoded and
// compared with a lowest-set-bit search, and the encoded one-hot selects data through the mux.
module tb_select;

  localparam int unsigned N = 6;
  localparam int unsigned IdxWidth = $clog2(N);

  logic        [       N-1:0] req;
  logic        [       N-1:0] onehot;
  logic        [IdxWidth-1:0] idx;
  logic                       valid;
  logic        [        11:0] data     [N];
  logic        [        11:0] data_sel;
  int unsigned                errors;

  wh_prio_enc #(
      .N(N)
  ) dut_enc (
      .req_i   (req),
      .onehot_o(onehot),
      .idx_o   (idx),
      .valid_o (valid)
  );

  wh_onehot_mux #(
      .T(logic [11:0]),
      .N(N)
  ) dut_mux (
      .sel_i (onehot),
      .data_i(data),
      .data_o(data_sel)
  );

  initial begin
    errors = 0;
    for (int unsigned i = 0; i < N; i++) data[i] = 12'(16'h0A50 + i * 16'h0111);
    for (int unsigned r = 0; r < (1 << N); r++) begin
      int first;
      req = N'(r);
      #1;
      first = -1;
      for (int i = int'(N) - 1; i >= 0; i--) begin
        if (req[i]) first = i;
      end
      if (valid != (first >= 0)) errors++;
      if (first >= 0) begin
        if (onehot != (N'(1) << first) || idx != IdxWidth'(first) || data_sel != data[first]) begin
          $display("tb_select: req %b onehot %b idx %0d data %h", req, onehot, idx, data_sel);
          errors++;
        end
      end else if (onehot != '0 || data_sel != '0) begin
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS common_select patterns %0d", 1 << N);
      $finish;
    end else begin
      $display("FAIL common_select errors %0d", errors);
      $fatal(1);
    end
  end

endmodule
