// Iterative radix-2 divider for DIV, DIVU, REM, REMU and their word forms.
// Latency: capture in cycle E, magnitudes in E+1, normalisation in E+2, one cycle per
// significant dividend bit, one sign-fix cycle, then done_valid_o: 4 cycles plus the
// dividend's significant bits (at most 68 for 64-bit operands, 36 for word forms). A zero
// divisor, a zero dividend or a divisor larger than the dividend skip the iterations.
// Handshakes: in_valid_i is accepted only while busy_o is low (the caller blocks the issue
// port while busy). The result is offered with done_valid_o until done_ready_i; the cycle
// both are high is the tag-broadcast cycle, and the unit is idle from the next cycle.
// The operation's branch mask is kept current with resolve_i in every state, and the
// operation is dropped in any state in the cycle kill_i names it by mask.
// Results follow the RISC-V M extension: x / 0 gives all ones and x % 0 gives x; the most
// negative value divided by -1 gives itself and remainder 0, which the magnitude algorithm
// produces without a special case.
module wh_div
  import wh_pkg::*;
  import wh_exec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_i,
    input  kill_t    kill_i,
    input  br_mask_t resolve_i,
    // Operation capture
    input  logic     in_valid_i,
    input  op_e      in_op_i,
    input  logic     in_is_word_i,
    input  xlen_t    in_a_i,
    input  xlen_t    in_b_i,
    input  rob_id_t  in_rob_id_i,
    input  br_mask_t in_br_mask_i,
    input  logic     in_rd_valid_i,
    input  preg_t    in_rd_preg_i,
    output logic     busy_o,
    // Result
    output logic     done_valid_o,
    input  logic     done_ready_i,
    output rob_id_t  done_rob_id_o,
    output br_mask_t done_br_mask_o,
    output logic     done_rd_valid_o,
    output preg_t    done_rd_preg_o,
    output xlen_t    done_result_o
);

  localparam int unsigned CountWidth = $clog2(XLEN) + 1;

  typedef enum logic [2:0] {
    DivIdle,  // no operation
    DivAbs,   // operands captured: take magnitudes and signs
    DivNorm,  // shift the dividend up by its leading zeros, detect early outs
    DivIter,  // one quotient bit per cycle
    DivFix,   // apply the signs, select quotient or remainder
    DivDone   // result offered until accepted
  } div_state_e;

  div_state_e state_d;
  div_state_e state_q;

  // Operation held for the whole division.
  rob_id_t rob_id_q;
  br_mask_t br_mask_q;  // unresolved older branches, kept current in every busy cycle
  logic rd_valid_q;
  preg_t rd_preg_q;
  logic is_rem_q;
  logic is_signed_q;
  logic is_word_q;

  xlen_t a_q;  // dividend as captured (word forms extended)
  xlen_t b_q;  // divisor as captured
  xlen_t dividend_q;  // magnitude; in DivIter the unconsumed bits, then the quotient
  xlen_t divisor_q;  // magnitude
  xlen_t rem_q;  // partial remainder
  logic q_neg_q;  // quotient is negative
  logic r_neg_q;  // remainder is negative
  logic by_zero_q;  // divisor is zero: special result
  logic [CountWidth-1:0] count_q;
  xlen_t result_q;

  logic live;
  logic accept;
  logic in_is_signed;
  xlen_t in_a_ext;
  xlen_t in_b_ext;

  assign live = !op_killed(kill_i, br_mask_q);
  assign accept = in_valid_i && (state_q == DivIdle) && !op_killed(kill_i, in_br_mask_i);

  // ---------------------------------------------------------------------------------------
  // Capture: word forms divide the sign- or zero-extended low words.
  // ---------------------------------------------------------------------------------------
  assign in_is_signed = (in_op_i == OP_DIV) || (in_op_i == OP_REM);

  always_comb begin
    if (!in_is_word_i) begin
      in_a_ext = in_a_i;
      in_b_ext = in_b_i;
    end else if (in_is_signed) begin
      in_a_ext = sext32(in_a_i[31:0]);
      in_b_ext = sext32(in_b_i[31:0]);
    end else begin
      in_a_ext = {32'b0, in_a_i[31:0]};
      in_b_ext = {32'b0, in_b_i[31:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rob_id_q    <= in_rob_id_i;
      rd_valid_q  <= in_rd_valid_i;
      rd_preg_q   <= in_rd_preg_i;
      is_rem_q    <= (in_op_i == OP_REM) || (in_op_i == OP_REMU);
      is_signed_q <= in_is_signed;
      is_word_q   <= in_is_word_i;
      a_q         <= in_a_ext;
      b_q         <= in_b_ext;
    end
  end

  // The branch mask is written at capture and in every busy cycle, so no bit resolved while
  // the division runs stays in it (a checkpoint is reused after its resolve broadcast).
  always_ff @(posedge clk_i) begin
    if (accept) begin
      br_mask_q <= br_mask_resolve(in_br_mask_i, resolve_i);
    end else if (state_q != DivIdle) begin
      br_mask_q <= br_mask_resolve(br_mask_q, resolve_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Magnitudes
  // ---------------------------------------------------------------------------------------
  logic a_neg;
  logic b_neg;

  assign a_neg = is_signed_q && a_q[XLEN-1];
  assign b_neg = is_signed_q && b_q[XLEN-1];

  // ---------------------------------------------------------------------------------------
  // Normalisation and early outs
  // ---------------------------------------------------------------------------------------
  logic [CountWidth-2:0] lead_zeros;
  logic                  dividend_zero;
  logic                  divisor_larger;

  wh_lzc #(
      .Width(XLEN)
  ) i_lzc (
      .data_i (dividend_q),
      .count_o(lead_zeros),
      .zero_o (dividend_zero)
  );

  assign divisor_larger = divisor_q > dividend_q;

  // ---------------------------------------------------------------------------------------
  // Iteration: shift the next dividend bit into the remainder and try the subtraction.
  // ---------------------------------------------------------------------------------------
  logic [XLEN:0] trial;
  logic          q_bit;

  assign trial = {rem_q, dividend_q[XLEN-1]} - {1'b0, divisor_q};
  assign q_bit = !trial[XLEN];

  // ---------------------------------------------------------------------------------------
  // Sign fix
  // ---------------------------------------------------------------------------------------
  xlen_t fix_value;
  logic  fix_negate;
  xlen_t fix_signed;
  xlen_t fix_result;

  assign fix_value  = is_rem_q ? rem_q : dividend_q;
  assign fix_negate = is_rem_q ? r_neg_q : q_neg_q;
  assign fix_signed = fix_negate ? (~fix_value + xlen_t'(1)) : fix_value;

  always_comb begin
    if (by_zero_q) begin
      fix_result = is_rem_q ? a_q : '1;
    end else begin
      fix_result = fix_signed;
    end
    if (is_word_q) begin
      fix_result = sext32(fix_result[31:0]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DivIdle: state_d = accept ? DivAbs : DivIdle;
      DivAbs:  state_d = DivNorm;
      DivNorm: begin
        if (by_zero_q || dividend_zero || divisor_larger) begin
          state_d = DivFix;
        end else begin
          state_d = DivIter;
        end
      end
      DivIter: state_d = (count_q == CountWidth'(1)) ? DivFix : DivIter;
      DivFix:  state_d = DivDone;
      DivDone: state_d = done_ready_i ? DivIdle : DivDone;
      default: state_d = DivIdle;
    endcase
    if (state_q != DivIdle && !live) begin
      state_d = DivIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= DivIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath next values, each owned by one state
  // ---------------------------------------------------------------------------------------
  logic                   mag_load;  // DivAbs: magnitudes and signs
  logic                   work_load;  // DivNorm, DivIter: dividend, remainder, count
  logic                   result_load;  // DivFix
  xlen_t                  dividend_d;
  xlen_t                  rem_d;
  logic  [CountWidth-1:0] count_d;

  assign mag_load    = state_q == DivAbs;
  assign work_load   = (state_q == DivNorm) || (state_q == DivIter);
  assign result_load = state_q == DivFix;

  always_comb begin
    if (state_q == DivNorm) begin
      count_d = CountWidth'(XLEN) - CountWidth'(lead_zeros);
      if (divisor_larger) begin
        // Quotient zero, remainder the whole dividend.
        dividend_d = '0;
        rem_d      = dividend_q;
      end else begin
        dividend_d = dividend_q << lead_zeros;
        rem_d      = '0;
      end
    end else begin
      count_d    = count_q - CountWidth'(1);
      dividend_d = {dividend_q[XLEN-2:0], q_bit};
      rem_d      = q_bit ? trial[XLEN-1:0] : {rem_q[XLEN-2:0], dividend_q[XLEN-1]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (mag_load) begin
      divisor_q <= b_neg ? (~b_q + xlen_t'(1)) : b_q;
      q_neg_q   <= a_neg ^ b_neg;
      r_neg_q   <= a_neg;
      by_zero_q <= (b_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_load) begin
      dividend_q <= a_neg ? (~a_q + xlen_t'(1)) : a_q;
    end else if (work_load) begin
      dividend_q <= dividend_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (work_load) begin
      rem_q   <= rem_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_load) begin
      result_q <= fix_result;
    end
  end

  assign busy_o          = state_q != DivIdle;
  assign done_valid_o    = (state_q == DivDone) && live;
  assign done_rob_id_o   = rob_id_q;
  assign done_br_mask_o  = br_mask_q;
  assign done_rd_valid_o = rd_valid_q;
  assign done_rd_preg_o  = rd_preg_q;
  assign done_result_o   = result_q;

endmodule
