// Pipelined 64x64 multiplier for MUL, MULH, MULHSU, MULHU and MULW.
// Latency: operands presented in cycle E (EX1) give the result on out_*_o in E+2 (EX3),
// combinationally after the final add; the caller registers it into write-back (E+3). One
// operation per cycle, no stall.
//   EX1: sixteen 16x16 unsigned partial products; for a signed operand with its sign bit set,
//        a correction row that subtracts the other operand times 2^64 (two's complement:
//        inverted operand in the upper half plus a constant 1 at bit 64).
//   EX2: carry-save reduction of the 19 rows to two.
//   EX3: 128-bit carry-propagate add, word select, sign extension of MULW.
// Handshakes: none. Every stage keeps its operation's branch mask current with resolve_i and
// drops the operation in the cycle kill_i names it by mask.
module wh_mul
  import wh_pkg::*;
  import wh_exec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_i,
    input  kill_t    kill_i,
    input  br_mask_t resolve_i,
    // EX1 inputs
    input  logic     in_valid_i,
    input  op_e      in_op_i,
    input  logic     in_is_word_i,
    input  xlen_t    in_a_i,
    input  xlen_t    in_b_i,
    input  rob_id_t  in_rob_id_i,
    input  br_mask_t in_br_mask_i,
    input  logic     in_rd_valid_i,
    input  preg_t    in_rd_preg_i,
    // EX3 outputs
    output logic     out_valid_o,
    output rob_id_t  out_rob_id_o,
    output br_mask_t out_br_mask_o,
    output logic     out_rd_valid_o,
    output preg_t    out_rd_preg_o,
    output xlen_t    out_result_o
);

  localparam int unsigned DigitWidth = 16;
  localparam int unsigned NumDigits = XLEN / DigitWidth;
  localparam int unsigned NumPp = NumDigits * NumDigits;
  localparam int unsigned PpWidth = 2 * DigitWidth;
  localparam int unsigned ProdWidth = 2 * XLEN;
  localparam int unsigned NumRows = NumPp + 3;  // partial products, two corrections, constant

  typedef logic [PpWidth-1:0] pp_t;
  typedef logic [ProdWidth-1:0] prod_t;

  // Operation metadata carried along the pipeline.
  typedef struct packed {
    rob_id_t  rob_id;
    br_mask_t br_mask;
    logic    rd_valid;
    preg_t   rd_preg;
    logic    high;     // MULH, MULHSU, MULHU: upper 64 bits
    logic    is_word;  // MULW: low 32 bits, sign-extended
  } mul_meta_t;

  // ---------------------------------------------------------------------------------------
  // EX1: partial products and sign corrections
  // ---------------------------------------------------------------------------------------
  logic                  a_signed;
  logic                  b_signed;
  logic                  a_neg;
  logic                  b_neg;
  pp_t       [NumPp-1:0] ex1_pp;
  xlen_t                 ex1_corr_a;  // subtracts b * 2^64 when a is negative
  xlen_t                 ex1_corr_b;  // subtracts a * 2^64 when b is negative
  logic      [      1:0] ex1_corr_count;
  mul_meta_t             ex1_meta;
  logic                  ex1_live;
  mul_meta_t             ex1_meta_next;

  assign a_signed = (in_op_i == OP_MULH) || (in_op_i == OP_MULHSU);
  assign b_signed = (in_op_i == OP_MULH);
  assign a_neg    = a_signed && in_a_i[XLEN-1];
  assign b_neg    = b_signed && in_b_i[XLEN-1];

  for (genvar i = 0; i < NumDigits; i++) begin : gen_digit_a
    for (genvar j = 0; j < NumDigits; j++) begin : gen_digit_b
      assign ex1_pp[i*NumDigits+j] = in_a_i[i*DigitWidth +: DigitWidth] *
                                     in_b_i[j*DigitWidth +: DigitWidth];
    end
  end

  assign ex1_corr_a = a_neg ? ~in_b_i : '0;
  assign ex1_corr_b = b_neg ? ~in_a_i : '0;
  assign ex1_corr_count = {1'b0, a_neg} + {1'b0, b_neg};

  assign ex1_meta.rob_id = in_rob_id_i;
  assign ex1_meta.br_mask = in_br_mask_i;
  assign ex1_meta.rd_valid = in_rd_valid_i;
  assign ex1_meta.rd_preg = in_rd_preg_i;
  assign ex1_meta.high = (in_op_i == OP_MULH) || (in_op_i == OP_MULHSU) || (in_op_i == OP_MULHU);
  assign ex1_meta.is_word = in_is_word_i;

  assign ex1_live = in_valid_i && !op_killed(kill_i, in_br_mask_i);

  always_comb begin
    ex1_meta_next         = ex1_meta;
    ex1_meta_next.br_mask = br_mask_resolve(ex1_meta.br_mask, resolve_i);
  end

  // ---------------------------------------------------------------------------------------
  // EX1 to EX2 registers
  // ---------------------------------------------------------------------------------------
  logic                  ex2_valid_q;
  pp_t       [NumPp-1:0] ex2_pp_q;
  xlen_t                 ex2_corr_a_q;
  xlen_t                 ex2_corr_b_q;
  logic      [      1:0] ex2_corr_count_q;
  mul_meta_t             ex2_meta_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ex2_valid_q <= 1'b0;
    end else begin
      ex2_valid_q <= ex1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex1_live) begin
      ex2_pp_q         <= ex1_pp;
      ex2_corr_a_q     <= ex1_corr_a;
      ex2_corr_b_q     <= ex1_corr_b;
      ex2_corr_count_q <= ex1_corr_count;
      ex2_meta_q       <= ex1_meta_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX2: place the rows at their weights and reduce them to two
  // ---------------------------------------------------------------------------------------
  prod_t     [NumRows-1:0] ex2_rows;
  prod_t                   ex2_sum;
  prod_t                   ex2_carry;
  logic                    ex2_live;
  mul_meta_t               ex2_meta_next;

  for (genvar i = 0; i < NumDigits; i++) begin : gen_row_a
    for (genvar j = 0; j < NumDigits; j++) begin : gen_row_b
      assign ex2_rows[i*NumDigits+j] = prod_t'(ex2_pp_q[i*NumDigits+j]) << ((i + j) * DigitWidth);
    end
  end

  assign ex2_rows[NumPp]   = {ex2_corr_a_q, {XLEN{1'b0}}};
  assign ex2_rows[NumPp+1] = {ex2_corr_b_q, {XLEN{1'b0}}};
  assign ex2_rows[NumPp+2] = {{(XLEN - 2) {1'b0}}, ex2_corr_count_q, {XLEN{1'b0}}};

  wh_csa_tree #(
      .Rows (NumRows),
      .Width(ProdWidth)
  ) i_csa_tree (
      .rows_i (ex2_rows),
      .sum_o  (ex2_sum),
      .carry_o(ex2_carry)
  );

  assign ex2_live = ex2_valid_q && !op_killed(kill_i, ex2_meta_q.br_mask);

  always_comb begin
    ex2_meta_next         = ex2_meta_q;
    ex2_meta_next.br_mask = br_mask_resolve(ex2_meta_q.br_mask, resolve_i);
  end

  // ---------------------------------------------------------------------------------------
  // EX2 to EX3 registers
  // ---------------------------------------------------------------------------------------
  logic      ex3_valid_q;
  prod_t     ex3_sum_q;
  prod_t     ex3_carry_q;
  mul_meta_t ex3_meta_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ex3_valid_q <= 1'b0;
    end else begin
      ex3_valid_q <= ex2_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex2_live) begin
      ex3_sum_q   <= ex2_sum;
      ex3_carry_q <= ex2_carry;
      ex3_meta_q  <= ex2_meta_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX3: final add and result select
  // ---------------------------------------------------------------------------------------
  prod_t ex3_product;
  xlen_t ex3_result;

  assign ex3_product = ex3_sum_q + ex3_carry_q;

  always_comb begin
    if (ex3_meta_q.high) begin
      ex3_result = ex3_product[ProdWidth-1:XLEN];
    end else if (ex3_meta_q.is_word) begin
      ex3_result = sext32(ex3_product[31:0]);
    end else begin
      ex3_result = ex3_product[XLEN-1:0];
    end
  end

  assign out_valid_o    = ex3_valid_q && !op_killed(kill_i, ex3_meta_q.br_mask);
  assign out_rob_id_o   = ex3_meta_q.rob_id;
  assign out_br_mask_o  = ex3_meta_q.br_mask;
  assign out_rd_valid_o = ex3_meta_q.rd_valid;
  assign out_rd_preg_o  = ex3_meta_q.rd_preg;
  assign out_result_o   = ex3_result;

endmodule
