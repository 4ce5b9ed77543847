`include "fb_assert.svh"

module fb_xbar_props
  import fb_pkg::*;
#(
    localparam int unsigned ROUTES = 3,
    localparam int unsigned SEQ_W  = 3
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic [   ROUTES-1:0] route_valid_i,
    input logic [XBAR_DSTS-1:0] dst_ready_i
);

  // fixed route pattern
  // source 2 forks to three destinations, source 17 to two, source 31 feeds
  // destination 27 alone; every other source and destination is unrouted
  localparam int unsigned ROUTE_SRC[ROUTES] = '{2, 17, 31};
  localparam int unsigned PLAIN_ROUTE = 2;
  localparam int unsigned NO_ROUTE = ROUTES;

  function automatic int unsigned route_of_dst(int unsigned d);
    case (d)
      5, 16, 38: return 0;
      0, 39:     return 1;
      27:        return 2;
      default:   return NO_ROUTE;
    endcase
  endfunction

  function automatic int unsigned route_of_src(int unsigned s);
    for (int unsigned r = 0; r < ROUTES; r++) begin
      if (ROUTE_SRC[r] == s) begin
        return r;
      end
    end
    return NO_ROUTE;
  endfunction

  // token r of a route carries its sequence number in the control field and
  // spread over the data field, with the source index in the top byte
  function automatic logic [TOKEN_W-1:0] token_of(int unsigned s, logic [SEQ_W-1:0] seq);
    return {seq, 8'(s), {8{seq}}};
  endfunction

  logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel;

  always_comb begin
    for (int unsigned d = 0; d < XBAR_DSTS; d++) begin
      sel[d] = (route_of_dst(d) == NO_ROUTE) ? XBAR_NONE : XBAR_SEL_W'(ROUTE_SRC[route_of_dst(d)]);
    end
  end

  // sources
  logic [   ROUTES-1:0][  SEQ_W-1:0] seq_q;
  logic [   ROUTES-1:0]              route_ready;
  logic [   ROUTES-1:0]              retire;
  logic [   ROUTES-1:0]              hold_q;

  logic [XBAR_SRCS-1:0]              src_valid;
  logic [XBAR_SRCS-1:0][TOKEN_W-1:0] src_token;
  logic [XBAR_SRCS-1:0]              src_ready;
  logic [XBAR_DSTS-1:0]              dst_valid;
  logic [XBAR_DSTS-1:0][TOKEN_W-1:0] dst_token;
  logic                              active;

  always_comb begin
    src_valid = '0;
    src_token = '0;
    for (int unsigned r = 0; r < ROUTES; r++) begin
      src_valid[ROUTE_SRC[r]] = route_valid_i[r];
      src_token[ROUTE_SRC[r]] = token_of(ROUTE_SRC[r], seq_q[r]);
      route_ready[r] = src_ready[ROUTE_SRC[r]];
    end
  end

  assign retire = route_valid_i & route_ready;

  for (genvar r = 0; r < ROUTES; r++) begin : gen_source
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_q[r]  <= '0;
        hold_q[r] <= 1'b0;
      end else if (flush_i) begin
        seq_q[r]  <= '0;
        hold_q[r] <= 1'b0;
      end else begin
        seq_q[r]  <= seq_q[r] + SEQ_W'(retire[r]);
        hold_q[r] <= route_valid_i[r] && !route_ready[r];
      end
    end
  end

  fb_xbar u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .sel_i      (sel),
      .src_valid_i(src_valid),
      .src_token_i(src_token),
      .src_ready_o(src_ready),
      .dst_valid_o(dst_valid),
      .dst_token_o(dst_token),
      .dst_ready_i(dst_ready_i),
      .active_o   (active)
  );

  // branches: each expects the tokens of its source in sequence
  logic [XBAR_DSTS-1:0][SEQ_W-1:0] expect_q;
  logic [XBAR_DSTS-1:0]            pop;

  assign pop = dst_valid & dst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else if (flush_i) begin
      expect_q <= '0;
    end else begin
      for (int unsigned d = 0; d < XBAR_DSTS; d++) begin
        expect_q[d] <= expect_q[d] + SEQ_W'(pop[d]);
      end
    end
  end

  // progress: cycles in a row that a valid source waits with every branch ready
  logic [ROUTES-1:0] branches_ready;
  logic [ROUTES-1:0] stalled;
  logic [ROUTES-1:0][1:0] stall_q;

  always_comb begin
    for (int unsigned r = 0; r < ROUTES; r++) begin
      branches_ready[r] = 1'b1;
      for (int unsigned d = 0; d < XBAR_DSTS; d++) begin
        if (route_of_dst(d) == r) begin
          branches_ready[r] &= dst_ready_i[d];
        end
      end
    end
  end

  assign stalled = route_valid_i & ~route_ready & branches_ready;

  for (genvar r = 0; r < ROUTES; r++) begin : gen_stall
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_q[r] <= '0;
      end else if (flush_i || !stalled[r]) begin
        stall_q[r] <= '0;
      end else if (stall_q[r] != 2'd3) begin
        stall_q[r] <= stall_q[r] + 1'b1;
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

  // a fork retires only when every branch holds or takes the token
  logic [XBAR_DSTS-1:0] branch_taken;
  logic [   ROUTES-1:0] every_branch_taken;

  assign branch_taken = u_xbar.accepted_q | u_xbar.take;

  always_comb begin
    for (int unsigned r = 0; r < ROUTES; r++) begin
      every_branch_taken[r] = 1'b1;
      for (int unsigned d = 0; d < XBAR_DSTS; d++) begin
        if (route_of_dst(d) == r) begin
          every_branch_taken[r] &= branch_taken[d];
        end
      end
    end
  end

  // a source holds its token until it is taken
  for (genvar r = 0; r < ROUTES; r++) begin : gen_source_check
    source_holds :
    assume property (@(posedge clk_i) !rst_ni || !hold_q[r] || route_valid_i[r]);
    fork_complete :
    assert property (@(posedge clk_i) !rst_ni || !retire[r] || every_branch_taken[r]);
    source_waits_once :
    assert property (@(posedge clk_i) !rst_ni || stall_q[r] < 2'd2);
    fork_drained :
    cover property (@(posedge clk_i) rst_ni && retire[r] && seq_q[r] == SEQ_W'(5));
  end

  // a branch runs at most one token ahead of its source's retire count (it
  // took the token, the fork did not finish yet) and at most two behind (its
  // stage is full)
  for (genvar d = 0; d < XBAR_DSTS; d++) begin : gen_branch_check
    if (route_of_dst(d) != NO_ROUTE) begin : gen_routed
      localparam int unsigned R = route_of_dst(d);

      branch_in_order :
      assert property (@(posedge clk_i) !rst_ni || !pop[d] || dst_token[d] == token_of(
          ROUTE_SRC[R], expect_q[d]
      ));
      branch_window :
      assert property (@(posedge clk_i) !rst_ni || SEQ_W'(seq_q[R] - expect_q[d] + 1'b1) <= SEQ_W'(3));
      branch_lags :
      cover property (@(posedge clk_i) rst_ni && SEQ_W'(seq_q[R] - expect_q[d]) == SEQ_W'(2));
      if (R != PLAIN_ROUTE) begin : gen_fork
        branch_leads :
        cover property (@(posedge clk_i) rst_ni && SEQ_W'(expect_q[d] - seq_q[R]) == SEQ_W'(1));
      end
    end else begin : gen_unrouted
      dst_idle :
      assert property (@(posedge clk_i) !rst_ni || !dst_valid[d]);
    end
  end

  for (genvar s = 0; s < XBAR_SRCS; s++) begin : gen_unrouted_check
    if (route_of_src(s) == NO_ROUTE) begin : gen_unrouted
      src_held :
      assert property (@(posedge clk_i) !rst_ni || !src_ready[s]);
    end
  end
`endif

  // the same obligations in simulation
  for (genvar d = 0; d < XBAR_DSTS; d++) begin : gen_branch_sva
    if (route_of_dst(d) != NO_ROUTE) begin : gen_routed
      localparam int unsigned R = route_of_dst(d);

      `FB_ASSERT(branch_in_order_sva,
                 pop[d] |-> dst_token[d] == token_of(ROUTE_SRC[R], expect_q[d]))
      `FB_ASSERT(branch_window_sva, SEQ_W'(seq_q[R] - expect_q[d] + 1'b1) <= SEQ_W'(3))
    end else begin : gen_unrouted
      `FB_ASSERT(dst_idle_sva, !dst_valid[d])
    end
  end

  for (genvar r = 0; r < ROUTES; r++) begin : gen_source_sva
    `FB_ASSERT(source_waits_once_sva, stall_q[r] < 2'd2)
  end

endmodule
