`include "fb_assert.svh"

module fb_merge_node_props
  import fb_pkg::*;
#(
    parameter  int unsigned DEPTH  = 6,
    parameter  bit          INT    = 1'b1,
    parameter  int unsigned CRD_W  = DATA_W,
    parameter  int unsigned VAL_W  = DATA_W,
    localparam int unsigned PASS_W = $clog2(DEPTH + 2) + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        flush_i,
    input logic                        a_valid_i,
    input fb_merge_elem_t              a_elem_i,
    input logic                        b_valid_i,
    input fb_merge_elem_t              b_elem_i,
    input logic                        out_pop_i,
    input logic                        arm_i,
    input logic           [DATA_W-1:0] watch_crd_i
);

  // coordinates and values narrowed to the proof's widths
  fb_merge_elem_t    a_elem;
  fb_merge_elem_t    b_elem;
  logic [DATA_W-1:0] watch_crd;

  assign a_elem = '{
          last: a_elem_i.last,
          crd: DATA_W'(a_elem_i.crd[CRD_W-1:0]),
          val: DATA_W'(a_elem_i.val[VAL_W-1:0])
      };
  assign b_elem = '{
          last: b_elem_i.last,
          crd: DATA_W'(b_elem_i.crd[CRD_W-1:0]),
          val: DATA_W'(b_elem_i.val[VAL_W-1:0])
      };
  assign watch_crd = DATA_W'(watch_crd_i[CRD_W-1:0]);

  logic           a_pop;
  logic           b_pop;
  logic           out_valid;
  fb_merge_elem_t out_elem;

  fb_merge_node #(
      .DEPTH(DEPTH)
  ) u_node (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .int_i      (INT),
      .a_valid_i  (a_valid_i),
      .a_elem_i   (a_elem),
      .a_pop_o    (a_pop),
      .b_valid_i  (b_valid_i),
      .b_elem_i   (b_elem),
      .b_pop_o    (b_pop),
      .out_valid_o(out_valid),
      .out_elem_o (out_elem),
      .out_pop_i  (out_pop_i)
  );

  // input streams
  // a presented element stays until it is popped, and a pass is a fiber of
  // increasing coordinates closed by a last element
  logic                        a_hold_q;
  fb_merge_elem_t              a_held_q;
  logic                        a_open_q;
  logic           [DATA_W-1:0] a_last_crd_q;
  logic                        b_hold_q;
  fb_merge_elem_t              b_held_q;
  logic                        b_open_q;
  logic           [DATA_W-1:0] b_last_crd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_hold_q     <= 1'b0;
      a_held_q     <= '0;
      a_open_q     <= 1'b0;
      a_last_crd_q <= '0;
      b_hold_q     <= 1'b0;
      b_held_q     <= '0;
      b_open_q     <= 1'b0;
      b_last_crd_q <= '0;
    end else if (flush_i) begin
      a_hold_q <= 1'b0;
      a_open_q <= 1'b0;
      b_hold_q <= 1'b0;
      b_open_q <= 1'b0;
    end else begin
      a_hold_q <= a_valid_i && !a_pop;
      a_held_q <= a_elem;
      if (a_pop) begin
        a_open_q     <= !a_elem.last;
        a_last_crd_q <= a_elem.crd;
      end

      b_hold_q <= b_valid_i && !b_pop;
      b_held_q <= b_elem;
      if (b_pop) begin
        b_open_q     <= !b_elem.last;
        b_last_crd_q <= b_elem.crd;
      end
    end
  end

  logic a_legal;
  logic b_legal;
  logic pop_legal;

  assign a_legal = (!a_hold_q || (a_valid_i && a_elem == a_held_q)) &&
      (!a_valid_i || a_elem.last || !a_open_q || a_elem.crd > a_last_crd_q);
  assign b_legal = (!b_hold_q || (b_valid_i && b_elem == b_held_q)) &&
      (!b_valid_i || b_elem.last || !b_open_q || b_elem.crd > b_last_crd_q);
  assign pop_legal = !out_pop_i || out_valid;

  // pass boundaries
  // passes_q counts the passes whose inputs have ended and whose last element
  // has not yet left the output
  logic              in_end;
  logic              out_fire;
  logic              out_end;
  logic              in_fresh_q;
  logic [PASS_W-1:0] passes_q;

  assign in_end   = a_pop && b_pop && a_elem.last && b_elem.last;
  assign out_fire = out_valid && out_pop_i;
  assign out_end  = out_fire && out_elem.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fresh_q <= 1'b1;
      passes_q   <= '0;
    end else if (flush_i) begin
      in_fresh_q <= 1'b1;
      passes_q   <= '0;
    end else begin
      if (in_end) begin
        in_fresh_q <= 1'b1;
      end else if (a_pop || b_pop) begin
        in_fresh_q <= 1'b0;
      end
      passes_q <= passes_q + PASS_W'(in_end) - PASS_W'(out_end);
    end
  end

  // output order
  logic              out_open_q;
  logic [DATA_W-1:0] out_last_crd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q     <= 1'b0;
      out_last_crd_q <= '0;
    end else if (flush_i) begin
      out_open_q <= 1'b0;
    end else if (out_fire) begin
      out_open_q     <= !out_elem.last;
      out_last_crd_q <= out_elem.crd;
    end
  end

  // watched coordinate of one pass
  // a pass chosen by arm_i at its start records the values its inputs carry
  // for watch_crd. Its output must carry that coordinate exactly once, with
  // the sum of both values, or a lone value unchanged.
  logic              watch_q;
  logic              watch_in_done_q;
  logic [PASS_W-1:0] watch_ahead_q;
  logic              a_has_q;
  logic [DATA_W-1:0] a_val_q;
  logic              b_has_q;
  logic [DATA_W-1:0] b_val_q;
  logic              out_seen_q;
  logic              arm;
  logic              watch_in;
  logic              watch_out;
  logic              a_hit;
  logic              b_hit;
  logic              out_hit;
  logic [DATA_W-1:0] expect_val;
  logic              expect_known;

  assign arm       = !watch_q && in_fresh_q && arm_i;
  assign watch_in  = arm || (watch_q && !watch_in_done_q);
  assign watch_out = watch_q && watch_ahead_q == '0;
  assign a_hit     = watch_in && a_pop && !a_elem.last && a_elem.crd == watch_crd;
  assign b_hit     = watch_in && b_pop && !b_elem.last && b_elem.crd == watch_crd;
  assign out_hit   = watch_out && out_fire && !out_elem.last && out_elem.crd == watch_crd;

  always_comb begin
    expect_known = 1'b1;
    expect_val   = a_has_q ? a_val_q : b_val_q;
    if (a_has_q && b_has_q) begin
      expect_val   = a_val_q + b_val_q;
      expect_known = INT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q         <= 1'b0;
      watch_in_done_q <= 1'b0;
      watch_ahead_q   <= '0;
      a_has_q         <= 1'b0;
      a_val_q         <= '0;
      b_has_q         <= 1'b0;
      b_val_q         <= '0;
      out_seen_q      <= 1'b0;
    end else if (flush_i) begin
      watch_q <= 1'b0;
    end else begin
      if (arm) begin
        watch_q         <= 1'b1;
        watch_in_done_q <= in_end;
        watch_ahead_q   <= passes_q - PASS_W'(out_end);
        a_has_q         <= 1'b0;
        b_has_q         <= 1'b0;
        out_seen_q      <= 1'b0;
      end else if (watch_q) begin
        if (in_end) begin
          watch_in_done_q <= 1'b1;
        end
        if (out_end && watch_ahead_q != '0) begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
        if (out_hit) begin
          out_seen_q <= 1'b1;
        end
        if (watch_out && out_end) begin
          watch_q <= 1'b0;
        end
      end

      if (a_hit) begin
        a_has_q <= 1'b1;
        a_val_q <= a_elem.val;
      end
      if (b_hit) begin
        b_has_q <= 1'b1;
        b_val_q <= b_elem.val;
      end
    end
  end

  logic out_increasing;
  logic last_together;
  logic hit_once;
  logic hit_from_input;
  logic hit_value;
  logic pass_complete;
  logic pass_in_order;

  assign out_increasing = !out_fire || out_elem.last || !out_open_q || out_elem.crd > out_last_crd_q;
  assign last_together = !((a_pop && a_elem.last) || (b_pop && b_elem.last)) || in_end;
  assign hit_once = !out_hit || !out_seen_q;
  assign hit_from_input = !out_hit || a_has_q || b_has_q;
  assign hit_value = !out_hit || !expect_known || out_elem.val == expect_val;
  assign pass_complete = !(watch_out && out_end) || out_seen_q == (a_has_q || b_has_q);
  assign pass_in_order = !(watch_out && out_fire) || watch_in_done_q || !out_elem.last;

`ifdef FORMAL
  // start in reset
  logic              started_q = 1'b0;
  logic [DATA_W-1:0] watch_crd_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    watch_crd_q <= watch_crd_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  fixed_watch :
  assume property (@(posedge clk_i) !started_q || watch_crd_i == watch_crd_q);
  a_stream :
  assume property (@(posedge clk_i) !rst_ni || a_legal);
  b_stream :
  assume property (@(posedge clk_i) !rst_ni || b_legal);
  out_pop :
  assume property (@(posedge clk_i) !rst_ni || pop_legal);

  // proof obligations
  output_increasing :
  assert property (@(posedge clk_i) !rst_ni || out_increasing);
  pass_ends_together :
  assert property (@(posedge clk_i) !rst_ni || last_together);
  watched_once :
  assert property (@(posedge clk_i) !rst_ni || hit_once);
  watched_from_input :
  assert property (@(posedge clk_i) !rst_ni || hit_from_input);
  watched_value :
  assert property (@(posedge clk_i) !rst_ni || hit_value);
  watched_kept :
  assert property (@(posedge clk_i) !rst_ni || pass_complete);
  watched_pass_order :
  assert property (@(posedge clk_i) !rst_ni || pass_in_order);

  // reachability
  both_sides_added :
  cover property (@(posedge clk_i) rst_ni && out_hit && a_has_q && b_has_q && watch_ahead_q == '0);
  second_pass_watched :
  cover property (@(posedge clk_i) rst_ni && arm && passes_q == PASS_W'(2));
`endif

  // the same obligations in simulation
  `FB_ASSERT(a_stream_sva, a_legal)
  `FB_ASSERT(b_stream_sva, b_legal)
  `FB_ASSERT(out_pop_sva, pop_legal)
  `FB_ASSERT(output_increasing_sva, out_increasing)
  `FB_ASSERT(pass_ends_together_sva, last_together)
  `FB_ASSERT(watched_once_sva, hit_once)
  `FB_ASSERT(watched_from_input_sva, hit_from_input)
  `FB_ASSERT(watched_value_sva, hit_value)
  `FB_ASSERT(watched_kept_sva, pass_complete)
  `FB_ASSERT(watched_pass_order_sva, pass_in_order)

endmodule
