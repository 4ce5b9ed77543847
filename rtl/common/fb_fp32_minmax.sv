module fb_fp32_minmax
  import fb_pkg::*;
(
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    input  logic        max_i,
    output logic [31:0] result_o
);

  localparam logic [7:0] EXP_ONES = '1;

  logic nan_a;
  logic nan_b;
  logic [31:0] key_a;
  logic [31:0] key_b;
  logic a_greater;

  assign nan_a = a_i[30:23] == EXP_ONES && a_i[22:0] != '0;
  assign nan_b = b_i[30:23] == EXP_ONES && b_i[22:0] != '0;

  // order-preserving keys; -0 sorts just below +0
  assign key_a = a_i[31] ? ~a_i : {1'b1, a_i[30:0]};
  assign key_b = b_i[31] ? ~b_i : {1'b1, b_i[30:0]};
  assign a_greater = key_a > key_b;

  always_comb begin
    if (nan_a || nan_b) begin
      result_o = FP32_CANON_NAN;
    end else if (a_greater == max_i) begin
      result_o = a_i;
    end else begin
      result_o = b_i;
    end
  end

endmodule
