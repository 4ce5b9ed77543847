`include "fb_assert.svh"

module fb_ring_stop
  import fb_pkg::*;
#(
    parameter int unsigned LANES = RING_LANES
) (
  input logic                      clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
  input logic                      rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic                      flush_i,
  input fb_lane_mode_e [LANES-1:0] mode_i,

  // incoming and outgoing links
  input  logic      [LANES-1:0] arrive_valid_i,
  input  fb_token_t [LANES-1:0] arrive_token_i,
  output logic      [LANES-1:0] arrive_ready_o,
  output logic      [LANES-1:0] depart_valid_o,
  output fb_token_t [LANES-1:0] depart_token_o,
  input  logic      [LANES-1:0] depart_ready_i,

  // crossbar destinations and sources
  input  logic      [LANES-1:0] inject_valid_i,
  input  fb_token_t [LANES-1:0] inject_token_i,
  output logic      [LANES-1:0] inject_ready_o,
  output logic      [LANES-1:0] eject_valid_o,
  output fb_token_t [LANES-1:0] eject_token_o,
  input  logic      [LANES-1:0] eject_ready_i
);

  localparam int unsigned COUNT_W = $clog2(RING_STAGE_DEPTH + 1);

  logic      [LANES-1:0]              receives;
  logic      [LANES-1:0]              passes;
  logic      [LANES-1:0]              ejects;
  logic      [LANES-1:0]              injects;
  logic      [LANES-1:0]              arrival_ready;
  logic      [LANES-1:0]              arrival_valid;
  fb_token_t [LANES-1:0]              arrival_token;
  logic      [LANES-1:0]              arrival_pop;
  logic      [LANES-1:0][COUNT_W-1:0] arrival_count;

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    assign passes[l]   = mode_i[l] == LANE_PASS;
    assign ejects[l]   = mode_i[l] == LANE_EJECT;
    assign injects[l]  = mode_i[l] == LANE_INJECT;
    assign receives[l] = passes[l] || ejects[l];

    // arrival register
    fb_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(RING_STAGE_DEPTH)
    ) u_arrival (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (arrive_valid_i[l] && receives[l]),
      .in_data_i  (arrive_token_i[l]),
      .in_ready_o (arrival_ready[l]),
      .out_valid_o(arrival_valid[l]),
      .out_data_o (arrival_token[l]),
      .out_ready_i(arrival_pop[l]),
      .count_o    (arrival_count[l])
    );

    assign arrive_ready_o[l] = arrival_ready[l] && receives[l];
    assign arrival_pop[l] = (passes[l] && depart_ready_i[l]) || (ejects[l] && eject_ready_i[l]);

    // lane select
    assign eject_valid_o[l] = ejects[l] && arrival_valid[l];
    assign eject_token_o[l] = arrival_token[l];
    assign depart_valid_o[l] = (passes[l] && arrival_valid[l]) || (injects[l] && inject_valid_i[l]);
    assign depart_token_o[l] = injects[l] ? inject_token_i[l] : arrival_token[l];
    assign inject_ready_o[l] = injects[l] && depart_ready_i[l];
  end

  // assertions
`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  for (genvar l = 0; l < LANES; l++) begin : gen_assert
    `FB_ASSERT(arrival_expected, arrive_valid_i[l] && !flush_i |-> receives[l])
    `FB_ASSERT(inject_expected, inject_valid_i[l] && !flush_i |-> injects[l])
    `FB_ASSERT(idle_lane_empty, mode_i[l] == LANE_OFF |-> arrival_count[l] == '0)
    `FB_ASSERT(ready_registered,
               arrive_ready_o[l] == (receives[l] && arrival_count[l] != COUNT_W'(RING_STAGE_DEPTH)))
    `FB_ASSERT(eject_stable,
               eject_valid_o[l] && !eject_ready_i[l] && !flush_i |=> eject_valid_o[l] && $stable(
                   eject_token_o[l]
               ))
    `FB_ASSERT(depart_stable,
               depart_valid_o[l] && !depart_ready_i[l] && !flush_i |=> depart_valid_o[l] && $stable(
                   depart_token_o[l]
               ))
  end
  `FB_ASSERT_KNOWN(mode_known, mode_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
