`include "fb_assert.svh"

module fb_xbar
  import fb_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      flush_i,
  input  logic      [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel_i,
  input  logic      [XBAR_SRCS-1:0]                 src_valid_i,
  input  fb_token_t [XBAR_SRCS-1:0]                 src_token_i,
  output logic      [XBAR_SRCS-1:0]                 src_ready_o,
  output logic      [XBAR_DSTS-1:0]                 dst_valid_o,
  output fb_token_t [XBAR_DSTS-1:0]                 dst_token_o,
  input  logic      [XBAR_DSTS-1:0]                 dst_ready_i,
  output logic                                      active_o
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned COUNT_W = 2;

  // decoded selects
  // the route is static for a job, so the one-hot form is registered and the
  // token path is a single and-or mux between source and stage registers
  logic [XBAR_DSTS-1:0][XBAR_SRCS-1:0] select_d, select_q;

  always_comb begin
    for (int d = 0; d < XBAR_DSTS; d++) begin
      for (int s = 0; s < XBAR_SRCS; s++) begin
        select_d[d][s] = (sel_i[d] == XBAR_SEL_W'(s));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (flush_i) begin
      select_q <= '0;
    end else begin
      select_q <= select_d;
    end
  end

  // destination stages
  fb_token_t [XBAR_DSTS-1:0][SLOTS-1:0] slot_q;
  logic [XBAR_DSTS-1:0] write_ptr_q, read_ptr_q;
  logic [XBAR_DSTS-1:0][COUNT_W-1:0] count_d, count_q;
  logic [XBAR_DSTS-1:0] valid_q, room_q;
  logic [XBAR_DSTS-1:0] accepted_d, accepted_q;

  logic      [XBAR_DSTS-1:0] offered;
  fb_token_t                 offered_token[XBAR_DSTS];
  logic      [XBAR_DSTS-1:0] retired;
  logic      [XBAR_DSTS-1:0] take;
  logic      [XBAR_DSTS-1:0] pop;

  // source mux
  always_comb begin
    for (int d = 0; d < XBAR_DSTS; d++) begin
      offered[d] = 1'b0;
      offered_token[d] = '0;
      retired[d] = 1'b0;
      for (int s = 0; s < XBAR_SRCS; s++) begin
        offered[d] = offered[d] | (select_q[d][s] & src_valid_i[s]);
        offered_token[d] = offered_token[d] | ({TOKEN_W{select_q[d][s]}} & src_token_i[s]);
        retired[d] = retired[d] | (select_q[d][s] & src_valid_i[s] & src_ready_o[s]);
      end
    end
  end

  // fork ready
  // a branch counts as ready when its stage has room or it already holds the
  // current token, so ready depends on registers only and never on valid
  logic [XBAR_SRCS-1:0] routed;

  always_comb begin
    for (int s = 0; s < XBAR_SRCS; s++) begin
      routed[s] = 1'b0;
      src_ready_o[s] = 1'b1;
      for (int d = 0; d < XBAR_DSTS; d++) begin
        routed[s] = routed[s] | select_q[d][s];
        src_ready_o[s] = src_ready_o[s] & (~select_q[d][s] | accepted_q[d] | room_q[d]);
      end
      src_ready_o[s] = src_ready_o[s] & routed[s];
    end
  end

  // stage update
  always_comb begin
    for (int d = 0; d < XBAR_DSTS; d++) begin
      take[d] = offered[d] & room_q[d] & ~accepted_q[d];
      pop[d] = valid_q[d] & dst_ready_i[d];
      count_d[d] = count_q[d] + COUNT_W'(take[d]) - COUNT_W'(pop[d]);
      accepted_d[d] = (accepted_q[d] | take[d]) & ~retired[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      valid_q <= '0;
      room_q <= '1;
      accepted_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      valid_q <= '0;
      room_q <= '1;
      accepted_q <= '0;
    end else begin
      for (int d = 0; d < XBAR_DSTS; d++) begin
        write_ptr_q[d] <= write_ptr_q[d] ^ take[d];
        read_ptr_q[d] <= read_ptr_q[d] ^ pop[d];
        count_q[d] <= count_d[d];
        valid_q[d] <= (count_d[d] != '0);
        room_q[d] <= (count_d[d] != COUNT_W'(SLOTS));
        accepted_q[d] <= accepted_d[d];
      end
    end
  end

  // stage payload, not reset
  always_ff @(posedge clk_i) begin
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (take[d]) begin
        slot_q[d][write_ptr_q[d]] <= offered_token[d];
      end
    end
  end

  always_comb begin
    for (int d = 0; d < XBAR_DSTS; d++) begin
      dst_valid_o[d] = valid_q[d];
      dst_token_o[d] = slot_q[d][read_ptr_q[d]];
    end
  end

  // activity, one cycle late
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= (|take) | (|pop);
    end
  end

  assign active_o = active_q;

  // assertions
`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  logic [XBAR_SRCS-1:0] every_branch_taken;
  logic [XBAR_SRCS-1:0] every_branch_ready;
  logic                 select_steady;

  always_comb begin
    for (int s = 0; s < XBAR_SRCS; s++) begin
      every_branch_taken[s] = 1'b1;
      every_branch_ready[s] = 1'b1;
      for (int d = 0; d < XBAR_DSTS; d++) begin
        every_branch_taken[s] &= ~select_q[d][s] | accepted_q[d] | take[d];
        every_branch_ready[s] &= ~select_q[d][s] | dst_ready_i[d];
      end
    end
  end

  assign select_steady = (select_d == select_q);

  for (genvar d = 0; d < XBAR_DSTS; d++) begin : gen_dst_assert
    `FB_ASSERT(
      dst_stable,
      dst_valid_o[d] && !dst_ready_i[d] && !flush_i |=> dst_valid_o[d] && $stable(dst_token_o[d]))
    `FB_ASSERT(no_overflow, take[d] |-> count_q[d] != COUNT_W'(SLOTS))
    `FB_ASSERT(no_underflow, pop[d] |-> count_q[d] != '0)
    `FB_ASSERT(no_second_take, take[d] |-> !accepted_q[d])
    `FB_ASSERT(taken_token_held, accepted_q[d] |-> offered[d])
    `FB_ASSERT(ready_frees_room, dst_ready_i[d] && !flush_i |=> room_q[d])
    `FB_ASSERT_ONEHOT0(select_onehot, select_q[d])
  end

  for (genvar s = 0; s < XBAR_SRCS; s++) begin : gen_src_assert
    `FB_ASSERT(src_stable,
               src_valid_i[s] && !src_ready_o[s] && routed[s] && !flush_i
               |=> src_valid_i[s] && $stable(
                 src_token_i[s]
               ))
    `FB_ASSERT(fork_complete, src_valid_i[s] && src_ready_o[s] |-> every_branch_taken[s])
    `FB_ASSERT(unrouted_not_ready, !routed[s] |-> !src_ready_o[s])
    `FB_ASSERT(bounded_wait,
               routed[s] && every_branch_ready[s] && select_steady && !flush_i |=> src_ready_o[s])
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
