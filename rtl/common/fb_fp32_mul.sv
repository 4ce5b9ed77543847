`include "fb_assert.svh"

module fb_fp32_mul
  import fb_pkg::*;
(
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        valid_o,
    output logic [31:0] prod_o
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned SPLIT_W = MANT_W / 2;
  localparam int unsigned PART_W = MANT_W + SPLIT_W;
  localparam int unsigned ZEROS_W = 5;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SEXP_W = 11;
  localparam int unsigned BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  typedef struct packed {
    logic special;
    logic [31:0] special_value;
    logic sign;
    logic shift_right;
    logic [SHIFT_W-1:0] shift;
    logic [EXP_W:0] exp;
  } scale_t;

  function automatic logic [ZEROS_W-1:0] leading_zeros(input logic [MANT_W-1:0] value);
    leading_zeros = ZEROS_W'(MANT_W);
    for (int i = 0; i < MANT_W; i++) begin
      if (value[i]) begin
        leading_zeros = ZEROS_W'(MANT_W - 1 - i);
      end
    end
  endfunction

  // unpack
  logic sign_a;
  logic sign_b;
  logic [EXP_W-1:0] exp_a;
  logic [EXP_W-1:0] exp_b;
  logic [FRAC_W-1:0] frac_a;
  logic [FRAC_W-1:0] frac_b;
  logic [MANT_W-1:0] mant_a;
  logic [MANT_W-1:0] mant_b;
  logic nan_a;
  logic nan_b;
  logic inf_a;
  logic inf_b;
  logic zero_a;
  logic zero_b;

  assign {sign_a, exp_a, frac_a} = a_i;
  assign {sign_b, exp_b, frac_b} = b_i;
  assign mant_a = {exp_a != '0, frac_a};
  assign mant_b = {exp_b != '0, frac_b};
  assign nan_a = exp_a == EXP_ONES && frac_a != '0;
  assign nan_b = exp_b == EXP_ONES && frac_b != '0;
  assign inf_a = exp_a == EXP_ONES && frac_a == '0;
  assign inf_b = exp_b == EXP_ONES && frac_b == '0;
  assign zero_a = exp_a == '0 && frac_a == '0;
  assign zero_b = exp_b == '0 && frac_b == '0;

  // exponent of the product with its leading one placed at bit PROD_W-2
  logic [ SEXP_W-1:0] exp_sum;
  logic [ SEXP_W-1:0] zeros;
  logic [ SEXP_W-1:0] exp_normal;
  logic [SHIFT_W-1:0] exp_limit;

  assign exp_sum = SEXP_W'({exp_a[EXP_W-1:1], exp_a[0] | (exp_a == '0)}) +
      SEXP_W'({exp_b[EXP_W-1:1], exp_b[0] | (exp_b == '0)}) - SEXP_W'(BIAS);
  assign zeros = SEXP_W'(leading_zeros(mant_a)) + SEXP_W'(leading_zeros(mant_b));
  assign exp_normal = exp_sum - zeros;
  assign exp_limit = SHIFT_W'(exp_sum - SEXP_W'(1));

  // shift left by the leading zeros, but never below exponent 1; shift right under it
  scale_t scale_d;
  logic [SEXP_W-1:0] right_amount;

  assign right_amount = SEXP_W'(1) - exp_sum;

  always_comb begin
    scale_d.sign = sign_a ^ sign_b;
    scale_d.special = 1'b1;
    if (nan_a || nan_b || (inf_a && zero_b) || (zero_a && inf_b)) begin
      scale_d.special_value = FP32_CANON_NAN;
    end else if (inf_a || inf_b) begin
      scale_d.special_value = {sign_a ^ sign_b, EXP_ONES, FRAC_W'(0)};
    end else if (zero_a || zero_b) begin
      scale_d.special_value = {sign_a ^ sign_b, EXP_W'(0), FRAC_W'(0)};
    end else begin
      scale_d.special = 1'b0;
      scale_d.special_value = '0;
    end
    if (exp_sum[SEXP_W-1] || exp_sum == '0) begin
      scale_d.shift_right = 1'b1;
      scale_d.shift = (right_amount > SEXP_W'(PROD_W)) ? SHIFT_W'(PROD_W) :
          right_amount[SHIFT_W-1:0];
      scale_d.exp = (EXP_W + 1)'(1);
    end else if ($signed(exp_normal) < $signed(SEXP_W'(1))) begin
      scale_d.shift_right = 1'b0;
      scale_d.shift = exp_limit;
      scale_d.exp = (EXP_W + 1)'(1);
    end else begin
      scale_d.shift_right = 1'b0;
      scale_d.shift = zeros[SHIFT_W-1:0];
      scale_d.exp = (exp_normal > SEXP_W'(EXP_ONES)) ? {1'b0, EXP_ONES} : exp_normal[EXP_W:0];
    end
  end

  // stage one: two partial products, because a whole 24 x 24 multiply does not fit one cycle
  logic [PART_W-1:0] part_low_q;
  logic [PART_W-1:0] part_high_q;
  scale_t part_scale_q;
  logic part_valid_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      part_low_q   <= mant_a * mant_b[SPLIT_W-1:0];
      part_high_q  <= mant_a * mant_b[MANT_W-1:SPLIT_W];
      part_scale_q <= scale_d;
    end
  end

  // stage two: product
  logic [PROD_W-1:0] product_q;
  scale_t product_scale_q;
  logic product_valid_q;

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      product_q <= PROD_W'(part_low_q) + {part_high_q, SPLIT_W'(0)};
      product_scale_q <= part_scale_q;
    end
  end

  // stage three: normalize, round, pack
  logic [PROD_W-1:0] normalized;
  logic right_lost;
  logic [MANT_W-1:0] mant;
  logic round_bit;
  logic sticky;
  logic [MANT_W:0] rounded;
  logic [MANT_W:0] mant_plus;
  /* verilator lint_off UNUSEDSIGNAL */  // the plain sum is the mantissa itself
  logic [MANT_W:0] mant_same;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W:0] exp_top;
  logic [EXP_W:0] exp_final;
  logic [MANT_W-1:0] mant_final;
  logic [31:0] prod_d;

  always_comb begin
    if (product_scale_q.shift_right) begin
      normalized = product_q >> product_scale_q.shift;
      right_lost = |(product_q & ~({PROD_W{1'b1}} << product_scale_q.shift));
    end else begin
      normalized = product_q << product_scale_q.shift;
      right_lost = 1'b0;
    end
  end

  always_comb begin
    if (normalized[PROD_W-1]) begin
      mant = normalized[PROD_W-1-:MANT_W];
      round_bit = normalized[MANT_W-1];
      sticky = |normalized[MANT_W-2:0] || right_lost;
      exp_top = product_scale_q.exp + 1'b1;
    end else begin
      mant = normalized[PROD_W-2-:MANT_W];
      round_bit = normalized[MANT_W-2];
      sticky = |normalized[MANT_W-3:0] || right_lost;
      exp_top = product_scale_q.exp;
    end
    rounded = (round_bit && (sticky || mant[0])) ? mant_plus : {1'b0, mant};
    if (rounded[MANT_W]) begin
      mant_final = rounded[MANT_W:1];
      exp_final  = exp_top + 1'b1;
    end else begin
      mant_final = rounded[MANT_W-1:0];
      exp_final  = exp_top;
    end
    if (product_scale_q.special) begin
      prod_d = product_scale_q.special_value;
    end else if (exp_final >= {1'b0, EXP_ONES}) begin
      prod_d = {product_scale_q.sign, EXP_ONES, FRAC_W'(0)};
    end else if (mant_final[MANT_W-1]) begin
      prod_d = {product_scale_q.sign, exp_final[EXP_W-1:0], mant_final[FRAC_W-1:0]};
    end else begin
      prod_d = {product_scale_q.sign, EXP_W'(0), mant_final[FRAC_W-1:0]};
    end
  end

  // prefix incrementer, so the round-up carry is log depth whatever synthesis picks
  fb_compound_add #(
      .WIDTH(MANT_W + 1)
  ) u_round (
      .a_i       ({1'b0, mant}),
      .b_i       ('0),
      .sum_o     (mant_same),
      .sum_plus_o(mant_plus)
  );

  logic [31:0] prod_q;
  logic prod_valid_q;

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      prod_q <= prod_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
    end else begin
      part_valid_q <= valid_i;
      product_valid_q <= part_valid_q;
      prod_valid_q <= product_valid_q;
    end
  end

  assign valid_o = prod_valid_q;
  assign prod_o  = prod_q;

  `FB_ASSERT_KNOWN(valid_known, valid_i)
  `FB_ASSERT(operands_known, valid_i |-> !$isunknown({a_i, b_i}))
  `FB_ASSERT(result_known, valid_o |-> !$isunknown(prod_o))

endmodule
