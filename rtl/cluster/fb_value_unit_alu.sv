`include "fb_assert.svh"

module fb_value_unit_alu
  import fb_pkg::*;
#(
    // the multiplier adds a third stage to every operation
    parameter bit MUL_EN = 1'b1
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  fb_alu_op_e              op_i,
    input  logic                    int_i,
    input  logic                    valid_i,
    input  logic       [DATA_W-1:0] a_i,
    input  logic       [DATA_W-1:0] b_i,
    // multiplier operands, equal to a_i and b_i whenever a multiply is issued
    /* verilator lint_off UNUSEDSIGNAL */  // read only with the multiplier
    input  logic       [DATA_W-1:0] mul_a_i,
    input  logic       [DATA_W-1:0] mul_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    valid_o,
    output logic       [DATA_W-1:0] res_o
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned QUARTER_W = DATA_W / 4;

  typedef enum logic [1:0] {
    SRC_OWN,
    SRC_FP_ADD,
    SRC_FP_MUL
  } fb_alu_src_e;

  logic                     fp_add_valid;
  logic                     fp_add_valid_out;
  logic        [DATA_W-1:0] fp_add_sum;

  fb_alu_src_e              src;
  logic                     int_not_less;
  logic        [DATA_W-1:0] int_sum;
  logic        [DATA_W-1:0] fp_select;
  logic        [DATA_W-1:0] own_result;

  logic                     stage1_valid_q;
  fb_alu_src_e              stage1_src_q;
  logic        [DATA_W-1:0] stage1_result_q;
  logic                     stage2_valid_q;
  fb_alu_src_e              stage2_src_q;
  logic        [DATA_W-1:0] stage2_result_q;

  // floating-point cells
  assign fp_add_valid = valid_i && !int_i && op_i == OP_ADD;

  fb_fp32_add u_fp_add (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fp_add_valid),
      .a_i    (a_i),
      .b_i    (b_i),
      .valid_o(fp_add_valid_out),
      .sum_o  (fp_add_sum)
  );

  // compare and select
  fb_fp32_minmax u_fp_minmax (
      .a_i     (a_i),
      .b_i     (b_i),
      .max_i   (op_i == OP_MAX),
      .result_o(fp_select)
  );

  // integer add and compare by halves, so that no 32-bit carry chain sits in stage 1
  logic [HALF_W:0] sum_low;
  logic [HALF_W-1:0] sum_high;
  logic [HALF_W-1:0] sum_high_carry;
  logic high_greater;
  logic high_equal;
  logic low_not_less;

  assign sum_low = {1'b0, a_i[HALF_W-1:0]} + {1'b0, b_i[HALF_W-1:0]};
  assign sum_high = a_i[DATA_W-1:HALF_W] + b_i[DATA_W-1:HALF_W];
  assign sum_high_carry = a_i[DATA_W-1:HALF_W] + b_i[DATA_W-1:HALF_W] + 1'b1;
  assign int_sum = {sum_low[HALF_W] ? sum_high_carry : sum_high, sum_low[HALF_W-1:0]};

  assign high_greater = $signed(a_i[DATA_W-1:HALF_W]) > $signed(b_i[DATA_W-1:HALF_W]);
  assign high_equal = a_i[DATA_W-1:HALF_W] == b_i[DATA_W-1:HALF_W];
  assign low_not_less = a_i[HALF_W-1:0] >= b_i[HALF_W-1:0];
  assign int_not_less = high_greater || (high_equal && low_not_less);

  always_comb begin
    src = SRC_OWN;
    own_result = '0;
    unique case (op_i)
      OP_MUL: begin
        if (!int_i) begin
          src = SRC_FP_MUL;
        end
      end
      OP_ADD: begin
        if (!int_i) begin
          src = SRC_FP_ADD;
        end
        own_result = int_sum;
      end
      OP_MAX:  own_result = !int_i ? fp_select : (int_not_less ? a_i : b_i);
      OP_MIN:  own_result = !int_i ? fp_select : (int_not_less ? b_i : a_i);
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_src_q   <= SRC_OWN;
      stage2_valid_q <= 1'b0;
      stage2_src_q   <= SRC_OWN;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      if (valid_i) begin
        stage1_src_q <= src;
      end
      if (stage1_valid_q) begin
        stage2_src_q <= stage1_src_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage1_result_q <= own_result;
    end
  end

  if (MUL_EN) begin : gen_mul
    logic fp_mul_valid;
    logic fp_mul_valid_out;
    logic [DATA_W-1:0] fp_mul_prod;

    assign fp_mul_valid = valid_i && !int_i && op_i == OP_MUL;

    fb_fp32_mul u_fp_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(fp_mul_valid),
        .a_i    (mul_a_i),
        .b_i    (mul_b_i),
        .valid_o(fp_mul_valid_out),
        .prod_o (fp_mul_prod)
    );

    // integer multiply: 16 x 8 partial products, then the low sum, then the cross terms
    logic stage1_int_mul_q;
    logic [HALF_W+QUARTER_W-1:0] stage1_low_a_q;
    logic [HALF_W+QUARTER_W-1:0] stage1_low_b_q;
    logic [HALF_W-1:0] stage1_cross_a_q;
    logic [HALF_W-1:0] stage1_cross_b_q;
    logic stage2_int_mul_q;
    logic [HALF_W-1:0] stage2_cross_q;
    logic stage3_valid_q;
    fb_alu_src_e stage3_src_q;
    logic [DATA_W-1:0] stage3_result_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        stage1_low_a_q   <= mul_a_i[HALF_W-1:0] * mul_b_i[QUARTER_W-1:0];
        stage1_low_b_q   <= mul_a_i[HALF_W-1:0] * mul_b_i[HALF_W-1:QUARTER_W];
        stage1_cross_a_q <= mul_a_i[DATA_W-1:HALF_W] * mul_b_i[HALF_W-1:0];
        stage1_cross_b_q <= mul_a_i[HALF_W-1:0] * mul_b_i[DATA_W-1:HALF_W];
      end
      if (stage1_valid_q) begin
        stage2_int_mul_q <= stage1_int_mul_q;
        stage2_result_q <= stage1_int_mul_q ?
            DATA_W'(stage1_low_a_q) + {stage1_low_b_q, QUARTER_W'(0)} : stage1_result_q;
        stage2_cross_q <= stage1_cross_a_q + stage1_cross_b_q;
      end
      if (stage2_valid_q) begin
        stage3_result_q <= (stage2_src_q == SRC_FP_ADD) ? fp_add_sum : stage2_result_q;
        if (stage2_int_mul_q) begin
          stage3_result_q[DATA_W-1:HALF_W] <= stage2_result_q[DATA_W-1:HALF_W] + stage2_cross_q;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage1_int_mul_q <= 1'b0;
        stage3_valid_q <= 1'b0;
        stage3_src_q <= SRC_OWN;
      end else begin
        if (valid_i) begin
          stage1_int_mul_q <= int_i && op_i == OP_MUL;
        end
        stage3_valid_q <= stage2_valid_q;
        if (stage2_valid_q) begin
          stage3_src_q <= stage2_src_q;
        end
      end
    end

    assign res_o   = (stage3_src_q == SRC_FP_MUL) ? fp_mul_prod : stage3_result_q;
    assign valid_o = stage3_valid_q;

    `FB_ASSERT(mul_operands, valid_i && op_i == OP_MUL |-> mul_a_i == a_i && mul_b_i == b_i)
    `FB_ASSERT(fp_add_latency, stage2_valid_q && stage2_src_q == SRC_FP_ADD |-> fp_add_valid_out)
    `FB_ASSERT(fp_mul_latency, stage3_valid_q && stage3_src_q == SRC_FP_MUL |-> fp_mul_valid_out)
  end else begin : gen_no_mul
    always_ff @(posedge clk_i) begin
      if (stage1_valid_q) begin
        stage2_result_q <= stage1_result_q;
      end
    end

    assign res_o   = (stage2_src_q == SRC_FP_ADD) ? fp_add_sum : stage2_result_q;
    assign valid_o = stage2_valid_q;

    `FB_ASSERT(no_mul, !(valid_i && op_i == OP_MUL))
    `FB_ASSERT(fp_add_latency, stage2_valid_q && stage2_src_q == SRC_FP_ADD |-> fp_add_valid_out)
  end

  // assertions
  `FB_ASSERT_KNOWN(valid_known, valid_i)

endmodule
