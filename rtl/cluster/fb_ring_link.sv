`include "fb_assert.svh"

module fb_ring_link
  import fb_pkg::*;
#(
    parameter int unsigned LANES = NUM_RING_LANES
) (
  input  logic                  clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                  flush_i,
  input  logic      [LANES-1:0] in_valid_i,
  input  fb_token_t [LANES-1:0] in_token_i,
  output logic      [LANES-1:0] in_ready_o,
  output logic      [LANES-1:0] out_valid_o,
  output fb_token_t [LANES-1:0] out_token_o,
  input  logic      [LANES-1:0] out_ready_i
);

  localparam int unsigned STAGES = 2;
  localparam int unsigned COUNT_W = $clog2(RING_STAGE_DEPTH + 1);

  logic      [LANES-1:0][  STAGES:0]              valid;
  fb_token_t [LANES-1:0][  STAGES:0]              token;
  logic      [LANES-1:0][  STAGES:0]              ready;
  logic      [LANES-1:0][STAGES-1:0][COUNT_W-1:0] count;

  // two stages of two entries per lane, each with registered ready
  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    assign valid[l][0]   = in_valid_i[l];
    assign token[l][0]   = in_token_i[l];
    assign in_ready_o[l] = ready[l][0];

    for (genvar s = 0; s < STAGES; s++) begin : gen_stage
      fb_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(RING_STAGE_DEPTH)
      ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (valid[l][s]),
        .in_data_i  (token[l][s]),
        .in_ready_o (ready[l][s]),
        .out_valid_o(valid[l][s+1]),
        .out_data_o (token[l][s+1]),
        .out_ready_i(ready[l][s+1]),
        .count_o    (count[l][s])
      );
    end

    assign out_valid_o[l]   = valid[l][STAGES];
    assign out_token_o[l]   = token[l][STAGES];
    assign ready[l][STAGES] = out_ready_i[l];
  end

  // assertions
`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  localparam int unsigned HELD = STAGES * RING_STAGE_DEPTH;
  localparam int unsigned SLOT_W = $clog2(HELD);
  localparam int unsigned HELD_W = $clog2(HELD + 1);

  // a copy of every accepted token, in order, checked against what leaves
  for (genvar l = 0; l < LANES; l++) begin : gen_model
    fb_token_t model_q[HELD];
    logic [SLOT_W-1:0] model_head_q;
    logic [SLOT_W-1:0] model_tail_q;
    logic [HELD_W-1:0] model_count_q;
    logic push;
    logic pop;

    assign push = in_valid_i[l] && in_ready_o[l];
    assign pop  = out_valid_o[l] && out_ready_i[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        model_head_q  <= '0;
        model_tail_q  <= '0;
        model_count_q <= '0;
      end else if (flush_i) begin
        model_head_q  <= '0;
        model_tail_q  <= '0;
        model_count_q <= '0;
      end else begin
        if (push) begin
          model_q[model_tail_q] <= in_token_i[l];
          model_tail_q <= model_tail_q + 1'b1;
        end
        if (pop) begin
          model_head_q <= model_head_q + 1'b1;
        end
        model_count_q <= model_count_q + HELD_W'(push) - HELD_W'(pop);
      end
    end

    `FB_ASSERT(token_in_order,
               pop |-> model_count_q != '0 && out_token_o[l] == model_q[model_head_q])
    `FB_ASSERT(none_lost, model_count_q == HELD_W'(count[l][0]) + HELD_W'(count[l][1]))
    `FB_ASSERT(ready_registered, in_ready_o[l] == (count[l][0] != COUNT_W'(RING_STAGE_DEPTH)))
    `FB_ASSERT(
        out_stable,
        out_valid_o[l] && !out_ready_i[l] && !flush_i |=> out_valid_o[l] && $stable(out_token_o[l]))
    `FB_ASSERT(flush_empties, flush_i |=> !out_valid_o[l] && model_count_q == '0)
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
