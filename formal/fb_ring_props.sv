`include "fb_assert.svh"

module fb_ring_props
  import fb_pkg::*;
#(
    parameter bit EJECT = 1'b0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      flush_i,
    input logic      in_valid_i,
    input fb_token_t in_token_i,
    input logic      out_ready_i,
    input logic      mark_first_i,
    input logic      mark_second_i
);

  // one hop: an injecting stop, a link, and a stop that passes the lane on or ejects it
  localparam int unsigned HELD = 3 * RING_STAGE_DEPTH;
  localparam int unsigned COUNT_W = $clog2(HELD + 1);
  localparam int unsigned STUCK_BOUND = 2;
  localparam fb_lane_mode_e LAST_MODE = EJECT ? LANE_EJECT : LANE_PASS;

  logic      in_ready;
  logic      link_valid;
  fb_token_t link_token;
  logic      link_ready;
  logic      hop_valid;
  fb_token_t hop_token;
  logic      hop_ready;
  logic      pass_valid;
  fb_token_t pass_token;
  logic      eject_valid;
  fb_token_t eject_token;
  logic      out_valid;
  fb_token_t out_token;

  /* verilator lint_off PINCONNECTEMPTY */
  fb_ring_stop #(
      .LANES(1)
  ) u_first (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .mode_i        (LANE_INJECT),
      .arrive_valid_i(1'b0),
      .arrive_token_i('0),
      .arrive_ready_o(),
      .depart_valid_o(link_valid),
      .depart_token_o(link_token),
      .depart_ready_i(link_ready),
      .inject_valid_i(in_valid_i),
      .inject_token_i(in_token_i),
      .inject_ready_o(in_ready),
      .eject_valid_o (),
      .eject_token_o (),
      .eject_ready_i (1'b0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fb_ring_link #(
      .LANES(1)
  ) u_link (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (link_valid),
      .in_token_i (link_token),
      .in_ready_o (link_ready),
      .out_valid_o(hop_valid),
      .out_token_o(hop_token),
      .out_ready_i(hop_ready)
  );

  fb_ring_stop #(
      .LANES(1)
  ) u_last (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .mode_i        (LAST_MODE),
      .arrive_valid_i(hop_valid),
      .arrive_token_i(hop_token),
      .arrive_ready_o(hop_ready),
      .depart_valid_o(pass_valid),
      .depart_token_o(pass_token),
      .depart_ready_i(out_ready_i),
      .inject_valid_i(1'b0),
      .inject_token_i('0),
      .inject_ready_o(),
      .eject_valid_o (eject_valid),
      .eject_token_o (eject_token),
      .eject_ready_i (out_ready_i)
  );

  assign out_valid = EJECT ? eject_valid : pass_valid;
  assign out_token = EJECT ? eject_token : pass_token;

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // tokens inside the hop, counted at its ends
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // cycles in a row in which the hop holds a token and offers none
  logic [COUNT_W-1:0] stuck_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q <= '0;
    end else if (flush_i || count_q == '0 || out_valid) begin
      stuck_q <= '0;
    end else if (stuck_q != '1) begin
      stuck_q <= stuck_q + 1'b1;
    end
  end

  // two marked tokens, as in the FIFO proof
  logic               first_busy_q;
  fb_token_t          first_token_q;
  logic [COUNT_W-1:0] first_ahead_q;
  logic               second_busy_q;
  fb_token_t          second_token_q;
  logic [COUNT_W-1:0] second_ahead_q;
  logic               first_leaves;
  logic               second_leaves;
  logic               mark_first;
  logic               mark_second;
  logic [COUNT_W-1:0] ahead_at_push;

  assign first_leaves  = first_busy_q && pop && first_ahead_q == '0;
  assign second_leaves = second_busy_q && pop && second_ahead_q == '0;
  assign mark_first    = push && mark_first_i && !first_busy_q && !second_busy_q && !flush_i;
  assign mark_second   = push && mark_second_i && first_busy_q && !second_busy_q && !flush_i;
  assign ahead_at_push = count_q - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_busy_q   <= 1'b0;
      first_token_q  <= '0;
      first_ahead_q  <= '0;
      second_busy_q  <= 1'b0;
      second_token_q <= '0;
      second_ahead_q <= '0;
    end else if (flush_i) begin
      first_busy_q  <= 1'b0;
      second_busy_q <= 1'b0;
    end else begin
      if (mark_first) begin
        first_busy_q  <= 1'b1;
        first_token_q <= in_token_i;
        first_ahead_q <= ahead_at_push;
      end else if (first_leaves) begin
        first_busy_q <= 1'b0;
      end else if (first_busy_q && pop) begin
        first_ahead_q <= first_ahead_q - 1'b1;
      end

      if (mark_second) begin
        second_busy_q  <= 1'b1;
        second_token_q <= in_token_i;
        second_ahead_q <= ahead_at_push;
      end else if (second_leaves) begin
        second_busy_q <= 1'b0;
      end else if (second_busy_q && pop) begin
        second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

`ifdef FORMAL
  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // proof obligations
  first_value :
  assert property (@(posedge clk_i) !rst_ni || !first_leaves || out_token == first_token_q);
  second_value :
  assert property (@(posedge clk_i) !rst_ni || !second_leaves || out_token == second_token_q);
  first_held :
  assert property (@(posedge clk_i) !rst_ni || !first_busy_q || first_ahead_q < count_q);
  second_held :
  assert property (@(posedge clk_i) !rst_ni || !second_busy_q || second_ahead_q < count_q);
  marks_ordered :
  assert property (@(posedge clk_i) !rst_ni || !(first_busy_q && second_busy_q) || first_ahead_q < second_ahead_q);
  none_invented :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || count_q != '0);
  count_bound :
  assert property (@(posedge clk_i) !rst_ni || count_q <= COUNT_W'(HELD));
  progress :
  assert property (@(posedge clk_i) !rst_ni || stuck_q <= COUNT_W'(STUCK_BOUND));

  // reachability
  full_hop_drains :
  cover property (@(posedge clk_i) rst_ni && second_leaves && count_q == COUNT_W'(HELD));
  stream_at_full_rate :
  cover property (@(posedge clk_i) rst_ni && push && pop && first_leaves && second_busy_q);
`endif

  // the same obligations in simulation
  `FB_ASSERT(first_value_sva, first_leaves |-> out_token == first_token_q)
  `FB_ASSERT(second_value_sva, second_leaves |-> out_token == second_token_q)
  `FB_ASSERT(first_held_sva, first_busy_q |-> first_ahead_q < count_q)
  `FB_ASSERT(second_held_sva, second_busy_q |-> second_ahead_q < count_q)
  `FB_ASSERT(marks_ordered_sva, first_busy_q && second_busy_q |-> first_ahead_q < second_ahead_q)
  `FB_ASSERT(none_invented_sva, out_valid |-> count_q != '0)
  `FB_ASSERT(count_bound_sva, count_q <= COUNT_W'(HELD))
  `FB_ASSERT(progress_sva, stuck_q <= COUNT_W'(STUCK_BOUND))

endmodule
