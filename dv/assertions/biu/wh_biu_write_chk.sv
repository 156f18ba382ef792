// Checker for wh_biu_write, bound by module type: the W beats taken for each accepted AW,
// in AW order, number exactly AxLEN + 1 (w_last on the last one and only there), and W beats
// are taken only while an AW is waiting for them.
module wh_biu_write_chk (
    input logic       clk_i,
    input logic       rst_i,
    input logic       accept,
    input logic [7:0] aw_len,
    input logic       w_take,
    input logic       w_last,
    input logic       order_valid
);

  int unsigned len_q    [$];
  int unsigned beats;
  logic        count_ok;

  always @(posedge clk_i) begin
    if (rst_i) begin
      len_q.delete();
      beats = 0;
    end else begin
      if (accept) len_q.push_back(int'(aw_len));
      if (w_take && len_q.size() > 0) begin
        if (w_last) begin
          void'(len_q.pop_front());
          beats = 0;
        end else begin
          beats++;
        end
      end
    end
  end

  // Compared before the edge: the beat taken now is the last exactly when it completes AxLEN.
  assign count_ok = !w_take || (len_q.size() > 0 && (w_last == (beats == len_q[0])));

  BiuWTakenWithAw_A :
  assert property (@(posedge clk_i) disable iff (rst_i) w_take |-> order_valid);
  BiuWBeatsPerAw_A :
  assert property (@(posedge clk_i) disable iff (rst_i) count_ok);

endmodule
