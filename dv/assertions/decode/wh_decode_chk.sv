// Checker for wh_decode, bound by module type: the decode_o group handshake (valid bits
// contiguous from slot 0, a held group stays unchanged until rename takes it or a kill drops
// it), the redirect pulse (one cycle, fetch not taken meanwhile), the pair marks (a head points
// at a valid tail slot of its group, or past its group into the next group rename takes; a
// tail has exactly one head in its group, or none there and a head of the previous group that
// points at it; no uop in two pairs) and exceptions without register operands.
module wh_decode_chk
  import wh_cfg_pkg::*;
  import wh_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_i,
    input logic                   fetch_ready_i,
    input logic [DecodeWidth-1:0] dec_valid_i,
    input uop_t [DecodeWidth-1:0] dec_uop_i,
    input logic                   dec_ready_i,
    input logic                   redirect_valid_i,
    input logic                   kill_i
);

  // Heads naming each slot of the group as their tail; slots of the next group named by heads
  // whose tail lies past the group.
  logic        [DecodeWidth-1:0][DecodeWidth-1:0] names_tail;
  logic        [DecodeWidth-1:0]                  head_bad;
  logic        [DecodeWidth-1:0]                  next_named;
  logic        [DecodeWidth-1:0]                  prev_named_q;
  int unsigned                                    n_valid;

  always_comb begin
    n_valid = 0;
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      n_valid += int'(dec_valid_i[s]);
    end
  end

  always_comb begin
    names_tail = '0;
    head_bad   = '0;
    next_named = '0;
    for (int unsigned h = 0; h < DecodeWidth; h++) begin
      int unsigned t;
      t = h + int'(dec_uop_i[h].mop_offset);
      if (dec_valid_i[h] && dec_uop_i[h].mop_head) begin
        if (dec_uop_i[h].mop_offset == '0 || dec_uop_i[h].mop_tail) begin
          head_bad[h] = 1'b1;
        end else if (t >= n_valid) begin
          // Pending head: the tail is in the next group, within its slots.
          if (t - n_valid >= DecodeWidth) begin
            head_bad[h] = 1'b1;
          end else begin
            next_named[t-n_valid] = 1'b1;
          end
        end else begin
          names_tail[t][h] = 1'b1;
          head_bad[h] = !dec_uop_i[t].mop_tail;
        end
      end
    end
  end

  // Groups reach rename in order; a kill drops the group and any pending head.
  always_ff @(posedge clk_i) begin
    if (rst_i || kill_i) begin
      prev_named_q <= '0;
    end else if ((dec_valid_i != '0) && dec_ready_i) begin
      prev_named_q <= next_named;
    end
  end

  for (genvar s = 0; s < DecodeWidth; s++) begin : gen_slot
    DecodeHeadPointsAtTail_A :
    assert property (@(posedge clk_i) disable iff (rst_i) !head_bad[s]);
    DecodeTailHasOneHead_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
                     (dec_valid_i[s] && dec_uop_i[s].mop_tail) |->
                     ($onehot(
        names_tail[s]
    ) || ((names_tail[s] == '0) && prev_named_q[s])));
    DecodeExcNoOperands_A :
    assert property (@(posedge clk_i) disable iff (rst_i)
                     (dec_valid_i[s] && dec_uop_i[s].exc_valid) |->
                     !(dec_uop_i[s].rd_valid || dec_uop_i[s].rs1_valid ||
                       dec_uop_i[s].rs2_valid || dec_uop_i[s].mop_head ||
                       dec_uop_i[s].mop_tail));
  end

  DecodeValidContiguous_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (dec_valid_i & (dec_valid_i + 1'b1)) == '0);
  DecodeHeldGroupStable_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
                   ((dec_valid_i != '0) && !dec_ready_i && !kill_i) |=>
                   ($stable(
      dec_valid_i
  ) && $stable(
      dec_uop_i
  )));
  DecodeRedirectPulse_A :
  assert property (@(posedge clk_i) disable iff (rst_i) redirect_valid_i |=> !redirect_valid_i);
  DecodeNoFetchDuringRedirect_A :
  assert property (@(posedge clk_i) disable iff (rst_i) redirect_valid_i |-> !fetch_ready_i);
  DecodeKillDropsGroup_A :
  assert property (@(posedge clk_i) disable iff (rst_i) kill_i |=> (dec_valid_i == '0) || $past(
      fetch_ready_i
  ));

endmodule
