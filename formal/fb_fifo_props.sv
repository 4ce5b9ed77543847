`include "fb_assert.svh"

module fb_fifo_props #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_first_i,
    input logic             mark_second_i
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  fb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .out_ready_i(out_ready_i),
      .count_o    (count)
  );

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // two marked words
  // each marked word keeps its value and the number of words ahead of it; it
  // must leave with that value exactly when no word is ahead, and the second
  // mark always stays behind the first
  logic               first_busy_q;
  logic [  WIDTH-1:0] first_data_q;
  logic [COUNT_W-1:0] first_ahead_q;
  logic               second_busy_q;
  logic [  WIDTH-1:0] second_data_q;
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
  assign ahead_at_push = count - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_busy_q   <= 1'b0;
      first_data_q   <= '0;
      first_ahead_q  <= '0;
      second_busy_q  <= 1'b0;
      second_data_q  <= '0;
      second_ahead_q <= '0;
    end else if (flush_i) begin
      first_busy_q  <= 1'b0;
      second_busy_q <= 1'b0;
    end else begin
      if (mark_first) begin
        first_busy_q  <= 1'b1;
        first_data_q  <= in_data_i;
        first_ahead_q <= ahead_at_push;
      end else if (first_leaves) begin
        first_busy_q <= 1'b0;
      end else if (first_busy_q && pop) begin
        first_ahead_q <= first_ahead_q - 1'b1;
      end

      if (mark_second) begin
        second_busy_q  <= 1'b1;
        second_data_q  <= in_data_i;
        second_ahead_q <= ahead_at_push;
      end else if (second_leaves) begin
        second_busy_q <= 1'b0;
      end else if (second_busy_q && pop) begin
        second_ahead_q <= second_ahead_q - 1'b1;
      end
    end
  end

  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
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
  assert property (@(posedge clk_i) !rst_ni || !first_leaves || out_data == first_data_q);
  second_value :
  assert property (@(posedge clk_i) !rst_ni || !second_leaves || out_data == second_data_q);
  first_held :
  assert property (@(posedge clk_i) !rst_ni || !first_busy_q || first_ahead_q < count);
  second_held :
  assert property (@(posedge clk_i) !rst_ni || !second_busy_q || second_ahead_q < count);
  marks_ordered :
  assert property (@(posedge clk_i) !rst_ni || !(first_busy_q && second_busy_q) || first_ahead_q < second_ahead_q);
  ready_exact :
  assert property (@(posedge clk_i) !rst_ni || in_ready == (count != FULL_COUNT));
  valid_exact :
  assert property (@(posedge clk_i) !rst_ni || out_valid == (count != '0));
  count_bound :
  assert property (@(posedge clk_i) !rst_ni || count <= FULL_COUNT);
  flush_empties :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || (count == '0 && !out_valid && in_ready));

  // reachability
  second_leaves_full :
  cover property (@(posedge clk_i) rst_ni && second_leaves && first_data_q != second_data_q && count == FULL_COUNT);
  push_pop_full :
  cover property (@(posedge clk_i) rst_ni && push && pop && count == FULL_COUNT - 1'b1);
`endif

  // the same obligations in simulation
  `FB_ASSERT(first_value_sva, first_leaves |-> out_data == first_data_q)
  `FB_ASSERT(second_value_sva, second_leaves |-> out_data == second_data_q)
  `FB_ASSERT(first_held_sva, first_busy_q |-> first_ahead_q < count)
  `FB_ASSERT(second_held_sva, second_busy_q |-> second_ahead_q < count)
  `FB_ASSERT(marks_ordered_sva, first_busy_q && second_busy_q |-> first_ahead_q < second_ahead_q)
  `FB_ASSERT(valid_exact_sva, out_valid == (count != '0))
  `FB_ASSERT(count_bound_sva, count <= FULL_COUNT)
  `FB_ASSERT(flush_empties_sva, flush_i |=> count == '0 && !out_valid && in_ready)

endmodule
