`include "fb_assert.svh"

module fb_value_unit_alu
  import fb_pkg::*;
#(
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
    output logic                    valid_o,
    output logic       [DATA_W-1:0] res_o
);

  localparam int unsigned HALF_W = DATA_W / 2;

  typedef enum logic [1:0] {
    SRC_OWN,
    SRC_FP_ADD,
    SRC_FP_MUL
  } fb_alu_src_e;

  logic                     fp_add_valid;
  logic                     fp_add_valid_out;
  logic        [DATA_W-1:0] fp_add_sum;
  logic                     fp_mul_valid_out;
  logic        [DATA_W-1:0] fp_mul_prod;

  fb_alu_src_e              src;
  logic                     int_not_less;
  logic        [DATA_W-1:0] fp_select;
  logic        [DATA_W-1:0] own_result;

  logic                     stage1_valid_q;
  fb_alu_src_e              stage1_src_q;
  logic                     stage1_int_mul_q;
  logic        [DATA_W-1:0] stage1_result_q;
  logic        [HALF_W-1:0] stage1_cross_a_q;
  logic        [HALF_W-1:0] stage1_cross_b_q;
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

  if (MUL_EN) begin : gen_mul
    logic fp_mul_valid;

    assign fp_mul_valid = valid_i && !int_i && op_i == OP_MUL;

    fb_fp32_mul u_fp_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(fp_mul_valid),
        .a_i    (a_i),
        .b_i    (b_i),
        .valid_o(fp_mul_valid_out),
        .prod_o (fp_mul_prod)
    );
  end else begin : gen_no_mul
    assign fp_mul_valid_out = 1'b0;
    assign fp_mul_prod = '0;

    `FB_ASSERT(no_mul, !(valid_i && op_i == OP_MUL))
  end

  // compare and select
  fb_fp32_minmax u_fp_minmax (
      .a_i     (a_i),
      .b_i     (b_i),
      .max_i   (op_i == OP_MAX),
      .result_o(fp_select)
  );

  assign int_not_less = $signed(a_i) >= $signed(b_i);

  always_comb begin
    src = SRC_OWN;
    own_result = '0;
    unique case (op_i)
      OP_MUL: begin
        if (!int_i) begin
          src = SRC_FP_MUL;
        end
        if (MUL_EN) begin
          own_result = a_i[HALF_W-1:0] * b_i[HALF_W-1:0];
        end
      end
      OP_ADD: begin
        if (!int_i) begin
          src = SRC_FP_ADD;
        end
        own_result = a_i + b_i;
      end
      OP_MAX:  own_result = !int_i ? fp_select : (int_not_less ? a_i : b_i);
      OP_MIN:  own_result = !int_i ? fp_select : (int_not_less ? b_i : a_i);
      default: ;
    endcase
  end

  // integer multiply takes the low product in stage 1 and the cross terms in stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_src_q <= SRC_OWN;
      stage1_int_mul_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage2_src_q <= SRC_OWN;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      if (valid_i) begin
        stage1_src_q <= src;
        stage1_int_mul_q <= MUL_EN && int_i && op_i == OP_MUL;
      end
      if (stage1_valid_q) begin
        stage2_src_q <= stage1_src_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage1_result_q  <= own_result;
      stage1_cross_a_q <= a_i[DATA_W-1:HALF_W] * b_i[HALF_W-1:0];
      stage1_cross_b_q <= a_i[HALF_W-1:0] * b_i[DATA_W-1:HALF_W];
    end
    if (stage1_valid_q) begin
      stage2_result_q <= stage1_result_q;
      if (stage1_int_mul_q) begin
        stage2_result_q[DATA_W-1:HALF_W] <= stage1_result_q[DATA_W-1:HALF_W] +
            stage1_cross_a_q + stage1_cross_b_q;
      end
    end
  end

  always_comb begin
    unique case (stage2_src_q)
      SRC_FP_ADD: res_o = fp_add_sum;
      SRC_FP_MUL: res_o = fp_mul_prod;
      default: res_o = stage2_result_q;
    endcase
  end

  assign valid_o = stage2_valid_q;

  // assertions
  `FB_ASSERT_KNOWN(valid_known, valid_i)
  `FB_ASSERT(fp_add_latency, stage2_valid_q && stage2_src_q == SRC_FP_ADD |-> fp_add_valid_out)
  `FB_ASSERT(fp_mul_latency, stage2_valid_q && stage2_src_q == SRC_FP_MUL |-> fp_mul_valid_out)

endmodule
