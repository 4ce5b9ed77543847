`timescale 1ns / 1ps

`include "fb_assert.svh"

module fb_stream_mon
  import fb_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      flush_i,
  input logic      coord_i,
  input logic      order_i,
  input logic      valid_i,
  input logic      ready_i,
  input fb_token_t token_i
);

  logic        fire;
  logic        done_q;
  logic        started_q;
  logic        last_value_q;
  logic        last_stop_q;
  logic        stop_seen_q;
  logic [1:0]  last_level_q;
  logic [1:0]  max_level_q;
  logic        have_crd_q;
  logic [31:0] last_crd_q;
  logic        tok_stop;
  logic [1:0]  tok_level;

  assign fire = valid_i && ready_i;
  assign tok_stop = fb_is_stop(token_i.ctl);
  assign tok_level = fb_stop_level(token_i.ctl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      started_q <= 1'b0;
      last_value_q <= 1'b0;
      last_stop_q <= 1'b0;
      stop_seen_q <= 1'b0;
      last_level_q <= '0;
      max_level_q <= '0;
      have_crd_q <= 1'b0;
      last_crd_q <= '0;
    end else if (flush_i) begin
      done_q <= 1'b0;
      started_q <= 1'b0;
      last_value_q <= 1'b0;
      last_stop_q <= 1'b0;
      stop_seen_q <= 1'b0;
      last_level_q <= '0;
      max_level_q <= '0;
      have_crd_q <= 1'b0;
      last_crd_q <= '0;
    end else if (fire) begin
      if (coord_i && order_i && have_crd_q && token_i.ctl == CTL_DATA && token_i.data <= last_crd_q) begin
        $display("%m: %0t coordinate %h after %h in one fiber", $time, token_i.data, last_crd_q);
      end
      if (last_value_q && !(token_i.ctl inside {CTL_DATA, CTL_EMPTY, CTL_S0}) && !(token_i.ctl == CTL_DONE && !stop_seen_q)) begin
        $display("%m: %0t token ctl %0d data %h after a value", $time, token_i.ctl, token_i.data);
      end
      started_q <= 1'b1;
      last_value_q <= (token_i.ctl == CTL_DATA) || (token_i.ctl == CTL_EMPTY);
      last_stop_q <= tok_stop;
      if (tok_stop) begin
        stop_seen_q <= 1'b1;
        last_level_q <= tok_level;
        if (!started_q || tok_level > max_level_q) max_level_q <= tok_level;
        have_crd_q <= 1'b0;
      end
      if (token_i.ctl == CTL_DONE) done_q <= 1'b1;
      if (token_i.ctl == CTL_DATA) begin
        have_crd_q <= 1'b1;
        last_crd_q <= token_i.data;
      end
    end
  end

  // handshake
  `FB_ASSERT(stream_stable, valid_i && !ready_i && !flush_i |=> valid_i && $stable(token_i) || flush_i)
  `FB_ASSERT(stream_known, !$isunknown(valid_i) && !(valid_i && $isunknown(token_i.ctl)))

  // stops and done nest, one done per stream
  `FB_ASSERT(stream_no_reserved, fire && !flush_i |-> token_i.ctl != CTL_RSVD)
  `FB_ASSERT(stream_nothing_after_done, fire && !flush_i |-> !done_q)
  // A stream without stops ends in a done after its values. One value is legal, and more are a
  // stream error that the unit taking them reports, so neither is flagged here.
  `FB_ASSERT(stream_fiber_closed_by_s0, fire && !flush_i && last_value_q |-> token_i.ctl inside {CTL_DATA, CTL_EMPTY, CTL_S0} ||
             token_i.ctl == CTL_DONE && !stop_seen_q)
  `FB_ASSERT(stream_done_after_top_stop, fire && !flush_i && started_q && token_i.ctl == CTL_DONE |->
             last_stop_q && last_level_q == max_level_q || !stop_seen_q)

  // coordinates strictly increase within a fiber
  `FB_ASSERT(stream_crd_increase, fire && !flush_i && coord_i && order_i && have_crd_q && token_i.ctl == CTL_DATA |-> token_i.data > last_crd_q)

endmodule
