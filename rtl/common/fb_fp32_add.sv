`include "fb_assert.svh"

module fb_fp32_add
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
    output logic [31:0] sum_o
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  localparam int unsigned FAR_W = MANT_W + 3;
  localparam int unsigned NEAR_W = MANT_W + 1;
  localparam int unsigned UPPER_W = MANT_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  typedef struct packed {
    logic special;
    logic [31:0] special_value;
    logic use_near;
    logic sign;
    logic eff_sub;
    logic [EXP_W-1:0] exp_big;
    logic [MANT_W-1:0] far_big;
    logic [FAR_W-1:0] far_small;
    logic near_zero;
    logic near_sign;
    logic [NEAR_W-1:0] near_minuend;
    logic [NEAR_W-1:0] near_subtrahend;
    logic [SHIFT_W-1:0] near_shift;
    logic near_room;
  } align_t;

  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [NEAR_W-1:0] value);
    leading_zeros = SHIFT_W'(NEAR_W);
    for (int i = 0; i < NEAR_W; i++) begin
      if (value[i]) begin
        leading_zeros = SHIFT_W'(NEAR_W - 1 - i);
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
  logic [EXP_W-1:0] eff_exp_a;
  logic [EXP_W-1:0] eff_exp_b;
  logic [MANT_W-1:0] mant_a;
  logic [MANT_W-1:0] mant_b;
  logic nan_a;
  logic nan_b;
  logic inf_a;
  logic inf_b;

  assign {sign_a, exp_a, frac_a} = a_i;
  assign {sign_b, exp_b, frac_b} = b_i;

  // subnormals take exponent 1 and no hidden bit
  assign eff_exp_a = {exp_a[EXP_W-1:1], exp_a[0] | (exp_a == '0)};
  assign eff_exp_b = {exp_b[EXP_W-1:1], exp_b[0] | (exp_b == '0)};
  assign mant_a = {exp_a != '0, frac_a};
  assign mant_b = {exp_b != '0, frac_b};
  assign nan_a = exp_a == EXP_ONES && frac_a != '0;
  assign nan_b = exp_b == EXP_ONES && frac_b != '0;
  assign inf_a = exp_a == EXP_ONES && frac_a == '0;
  assign inf_b = exp_b == EXP_ONES && frac_b == '0;

  // exponent compare and swap
  logic [EXP_W:0] diff_ab;
  logic [EXP_W-1:0] diff_ba;
  logic a_big;
  logic [EXP_W-1:0] exp_diff;
  logic [EXP_W-1:0] exp_big;
  logic [MANT_W-1:0] mant_big;
  logic [MANT_W-1:0] mant_small;
  logic sign_big;
  logic eff_sub;

  assign diff_ab = {1'b0, eff_exp_a} - {1'b0, eff_exp_b};
  assign diff_ba = eff_exp_b - eff_exp_a;
  assign a_big = !diff_ab[EXP_W];
  assign exp_diff = a_big ? diff_ab[EXP_W-1:0] : diff_ba;
  assign exp_big = a_big ? eff_exp_a : eff_exp_b;
  assign mant_big = a_big ? mant_a : mant_b;
  assign mant_small = a_big ? mant_b : mant_a;
  assign sign_big = a_big ? sign_a : sign_b;
  assign eff_sub = sign_a ^ sign_b;

  // far path alignment with guard, round and sticky
  logic [SHIFT_W-1:0] far_shift;
  logic [FAR_W-1:0] small_extended;
  logic [FAR_W-1:0] small_shifted;
  logic small_lost;

  assign far_shift = (exp_diff > EXP_W'(FAR_W)) ? SHIFT_W'(FAR_W) : exp_diff[SHIFT_W-1:0];
  assign small_extended = {mant_small, 3'b000};
  assign small_shifted = small_extended >> far_shift;
  assign small_lost = |(small_extended & ~({FAR_W{1'b1}} << far_shift));

  // near path operands, compare and leading-zero anticipation
  logic [NEAR_W-1:0] near_x;
  logic [NEAR_W-1:0] near_y;
  logic near_y_greater;
  logic [NEAR_W-1:0] indicator_x;
  logic [NEAR_W-1:0] indicator_y;
  logic [SHIFT_W-1:0] zeros_x;
  logic [SHIFT_W-1:0] zeros_y;
  logic [SHIFT_W-1:0] zeros_predicted;
  logic [EXP_W-1:0] shift_limit;
  logic [SHIFT_W-1:0] near_shift;
  logic keeps_top;

  assign near_x = {mant_big, 1'b0};
  assign near_y = exp_diff[0] ? {1'b0, mant_small} : {mant_small, 1'b0};
  assign near_y_greater = near_y > near_x;

  // the predicted leading one is exact or one place too high
  always_comb begin
    for (int j = 0; j < NEAR_W; j++) begin
      if (j == 0) begin
        indicator_x[j] = near_x[j] ^ near_y[j];
        indicator_y[j] = near_x[j] ^ near_y[j];
      end else begin
        indicator_x[j] = (near_x[j] ^ near_y[j]) & !(!near_x[j-1] & near_y[j-1]);
        indicator_y[j] = (near_x[j] ^ near_y[j]) & !(near_x[j-1] & !near_y[j-1]);
      end
    end
  end

  assign zeros_x = leading_zeros(indicator_x);
  assign zeros_y = leading_zeros(indicator_y);
  assign zeros_predicted = near_y_greater ? zeros_y : zeros_x;

  // shift no further than exponent 1, which leaves a subnormal
  assign shift_limit = exp_big - 1'b1;
  assign near_shift = (EXP_W'(zeros_predicted) > shift_limit) ? shift_limit[SHIFT_W-1:0] :
      zeros_predicted;

  // with one place of alignment, a difference that keeps its top bit goes the far way
  assign keeps_top = {mant_big[MANT_W-2:0], 1'b0} >= mant_small;

  // specials
  logic any_nan;
  logic [31:0] special_value;

  assign any_nan = nan_a || nan_b || (inf_a && inf_b && eff_sub);
  always_comb begin
    if (any_nan) begin
      special_value = FP32_CANON_NAN;
    end else if (inf_a) begin
      special_value = a_i;
    end else begin
      special_value = b_i;
    end
  end

  // stage one register
  align_t align_d;
  align_t align_q;
  logic   align_valid_q;

  always_comb begin
    align_d.special = any_nan || inf_a || inf_b;
    align_d.special_value = special_value;
    align_d.use_near = eff_sub && (exp_diff == '0 || (exp_diff == EXP_W'(1) && !keeps_top));
    align_d.sign = sign_big;
    align_d.eff_sub = eff_sub;
    align_d.exp_big = exp_big;
    align_d.far_big = mant_big;
    align_d.far_small = {small_shifted[FAR_W-1:1], small_shifted[0] | small_lost};
    align_d.near_zero = near_x == near_y;
    align_d.near_sign = sign_big ^ near_y_greater;
    align_d.near_minuend = near_y_greater ? near_y : near_x;
    align_d.near_subtrahend = near_y_greater ? near_x : near_y;
    align_d.near_shift = near_shift;
    align_d.near_room = EXP_W'(zeros_predicted) < shift_limit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      align_q <= align_d;
    end
  end

  // far path: compound adder on the bits above guard, round and sticky
  logic [UPPER_W-1:0] upper_big;
  logic [UPPER_W-1:0] upper_small;
  logic [2:0] low_small;
  logic low_carry;
  logic [2:0] low;
  logic [UPPER_W-1:0] upper_sum;
  logic [UPPER_W-1:0] upper_sum_plus;

  assign upper_big = {1'b0, align_q.far_big};
  assign upper_small = {UPPER_W{align_q.eff_sub}} ^ {1'b0, align_q.far_small[FAR_W-1:3]};
  assign low_small = {3{align_q.eff_sub}} ^ align_q.far_small[2:0];
  assign {low_carry, low} = {1'b0, low_small} + {3'b000, align_q.eff_sub};

  fb_compound_add #(
      .WIDTH(UPPER_W)
  ) u_far_add (
      .a_i       (upper_big),
      .b_i       (upper_small),
      .sum_o     (upper_sum),
      .sum_plus_o(upper_sum_plus)
  );

  // round up decisions for the three places the leading one can take
  logic round_at_top;
  logic round_at_carry;
  logic round_at_cancel;
  logic [UPPER_W-1:0] far_upper;
  logic [UPPER_W-1:0] far_cancel;
  logic [MANT_W-1:0] far_mant;
  logic [EXP_W:0] far_exp;

  assign round_at_top = low[2] && (low[1] || low[0] || upper_sum[0]);
  assign round_at_carry = upper_sum[0] && (low != '0 || upper_sum[1]);
  assign round_at_cancel = low[1] && (low[0] || low[2]);

  always_comb begin
    far_upper = upper_sum;
    far_cancel = '0;
    far_mant = '0;
    far_exp = {1'b0, align_q.exp_big};
    if (!align_q.eff_sub && upper_sum[UPPER_W-1]) begin
      far_upper = round_at_carry ? upper_sum_plus : upper_sum;
      far_mant  = far_upper[UPPER_W-1:1];
      far_exp   = align_q.exp_big + 1'b1;
    end else if (!align_q.eff_sub || (low_carry ? upper_sum_plus[MANT_W-1] :
                                      upper_sum[MANT_W-1])) begin
      // low_carry and a round up exclude each other: low_carry leaves the low bits zero
      far_upper = (low_carry || round_at_top) ? upper_sum_plus : upper_sum;
      if (far_upper[UPPER_W-1]) begin
        far_mant = far_upper[UPPER_W-1:1];
        far_exp  = align_q.exp_big + 1'b1;
      end else begin
        far_mant = far_upper[MANT_W-1:0];
      end
    end else begin
      if (low_carry || (round_at_cancel && low[2])) begin
        far_cancel = {upper_sum_plus[MANT_W-1:0], 1'b0};
      end else begin
        far_cancel = {upper_sum[MANT_W-1:0], low[2] | round_at_cancel};
      end
      if (far_cancel[UPPER_W-1]) begin
        far_mant = far_cancel[UPPER_W-1:1];
      end else begin
        far_mant = far_cancel[MANT_W-1:0];
        far_exp  = align_q.exp_big - 1'b1;
      end
    end
  end

  logic [31:0] far_result;

  always_comb begin
    if (far_exp >= {1'b0, EXP_ONES}) begin
      far_result = {align_q.sign, EXP_ONES, FRAC_W'(0)};
    end else if (far_mant[MANT_W-1]) begin
      far_result = {align_q.sign, far_exp[EXP_W-1:0], far_mant[FRAC_W-1:0]};
    end else begin
      far_result = {align_q.sign, EXP_W'(0), far_mant[FRAC_W-1:0]};
    end
  end

  // near path: exact difference, anticipated shift, one-place correction
  logic [NEAR_W-1:0] near_difference;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sum with carry in is a difference
  logic [NEAR_W-1:0] near_difference_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NEAR_W-1:0] near_shifted;
  logic [NEAR_W-1:0] near_normalized;
  logic [EXP_W-1:0] near_exp_shifted;
  logic [EXP_W-1:0] near_exp;
  logic [31:0] near_result;

  fb_compound_add #(
      .WIDTH(NEAR_W)
  ) u_near_subtract (
      .a_i       (align_q.near_minuend),
      .b_i       (~align_q.near_subtrahend),
      .sum_o     (near_difference_unused),
      .sum_plus_o(near_difference)
  );

  assign near_exp_shifted = align_q.exp_big - EXP_W'(align_q.near_shift);
  assign near_shifted = near_difference << align_q.near_shift;

  always_comb begin
    near_normalized = near_shifted;
    near_exp = near_exp_shifted;
    if (!near_shifted[NEAR_W-1] && align_q.near_room) begin
      near_normalized = {near_shifted[NEAR_W-2:0], 1'b0};
      near_exp = near_exp_shifted - 1'b1;
    end
    if (align_q.near_zero) begin
      near_result = '0;
    end else if (near_normalized[NEAR_W-1]) begin
      near_result = {align_q.near_sign, near_exp, near_normalized[NEAR_W-2:1]};
    end else begin
      near_result = {align_q.near_sign, EXP_W'(0), near_normalized[NEAR_W-2:1]};
    end
  end

  // stage two register
  logic [31:0] sum_d;
  logic [31:0] sum_q;
  logic sum_valid_q;

  always_comb begin
    if (align_q.special) begin
      sum_d = align_q.special_value;
    end else if (align_q.use_near) begin
      sum_d = near_result;
    end else begin
      sum_d = far_result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= align_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      sum_q <= sum_d;
    end
  end

  assign valid_o = sum_valid_q;
  assign sum_o   = sum_q;

  `FB_ASSERT_KNOWN(valid_known, valid_i)
  `FB_ASSERT(operands_known, valid_i |-> !$isunknown({a_i, b_i}))
  `FB_ASSERT(result_known, valid_o |-> !$isunknown(sum_o))
  `FB_ASSERT(
      near_bit_zero,
      align_valid_q && align_q.use_near && !align_q.special && !align_q.near_zero |-> !near_normalized[0])

endmodule
