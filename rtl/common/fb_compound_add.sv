`include "fb_assert.svh"

module fb_compound_add #(
    parameter int unsigned WIDTH = 25
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    output logic [WIDTH-1:0] sum_o,
    output logic [WIDTH-1:0] sum_plus_o
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  // kogge-stone prefix tree shared by both sums
  logic [WIDTH-1:0] group_generate [LEVELS+1];
  logic [WIDTH-1:0] group_propagate[LEVELS+1];
  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] carry;
  logic [WIDTH-1:0] carry_plus;

  assign half_sum = a_i ^ b_i;
  assign group_generate[0] = a_i & b_i;
  assign group_propagate[0] = half_sum;

  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    localparam int unsigned SPAN = 1 << level;
    for (genvar i = 0; i < WIDTH; i++) begin : gen_bit
      if (i >= SPAN) begin : gen_merge
        assign group_generate[level+1][i] = group_generate[level][i] |
            (group_propagate[level][i] & group_generate[level][i-SPAN]);
        assign group_propagate[level+1][i] = group_propagate[level][i] &
            group_propagate[level][i-SPAN];
      end else begin : gen_pass
        assign group_generate[level+1][i]  = group_generate[level][i];
        assign group_propagate[level+1][i] = group_propagate[level][i];
      end
    end
  end

  // carries into each bit without and with a carry into bit 0
  assign carry = {group_generate[LEVELS][WIDTH-2:0], 1'b0};
  assign carry_plus = {
    group_generate[LEVELS][WIDTH-2:0] | group_propagate[LEVELS][WIDTH-2:0], 1'b1
  };

  assign sum_o = half_sum ^ carry;
  assign sum_plus_o = half_sum ^ carry_plus;

  `FB_ASSERT_INIT(width_supported, WIDTH >= 2)

endmodule
