`include "fb_assert.svh"

module fb_writer_pack
  import fb_pkg::*;
#(
    parameter int unsigned WORD_DEPTH = 2
) (
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              flush_i,
    input  logic              wide_i,
    input  logic [DATA_W-1:0] cap_i,
    input  logic              entry_valid_i,
    input  logic [DATA_W-1:0] entry_data_i,
    output logic              entry_ready_o,
    output logic              at_cap_o,
    output logic              pair_at_cap_o,
    input  logic              whole_valid_i,
    input  logic [WORD_W-1:0] whole_data_i,
    output logic              whole_ready_o,
    input  logic              close_i,
    output logic              drained_o,
    output logic [DATA_W-1:0] count_o,
    output logic              word_valid_o,
    output logic [WORD_W-1:0] word_data_o,
    input  logic              word_pop_i,
    input  logic              append_i,
    output logic [DATA_W-1:0] appended_o
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned COUNT_LOW_W = DATA_W / 2;
  localparam int unsigned COUNT_HIGH_W = DATA_W - COUNT_LOW_W;

  logic [WORD_W-1:0] word_q;
  logic [WORD_W-1:0] word_d;
  logic [1:0] slot_q;
  logic [1:0] slot_d;
  logic [DATA_W-1:0] count_q;
  logic [DATA_W-1:0] count_d;
  logic last_slot;
  logic queue_ready;
  logic queue_push;
  logic [WORD_W-1:0] queue_data;
  logic accept;
  logic partial_push;
  logic fresh_q;
  logic at_cap_q;
  logic at_cap_d;
  logic pair_at_cap_q;
  logic pair_at_cap_d;
  logic [DATA_W-1:0] count_plus_one;
  logic [DATA_W-1:0] count_plus_two;
  logic [COUNT_LOW_W:0] low_plus_one;
  logic [COUNT_LOW_W:0] low_plus_two;
  logic [COUNT_HIGH_W-1:0] high_next_q;
  logic [COUNT_HIGH_W-1:0] high_next_d;
  logic count_wrap;

  assign last_slot = wide_i ? (slot_q == 2'd1) : (slot_q == 2'd3);
  assign entry_ready_o = !last_slot || queue_ready;
  assign accept = entry_valid_i && entry_ready_o;
  assign partial_push = close_i && (slot_q != '0) && queue_ready;
  assign whole_ready_o = queue_ready;

  // The capacity flags are registered, compared a cycle ahead with each count the step can
  // choose, to keep the compare off the step's path. Until the first entry after a reset or flush
  // the count is zero and the flags come from the capacity alone, which changes at a job's start.
  assign at_cap_o = fresh_q ? (cap_i == '0) : at_cap_q;

  // Whole words keep the count even, so a pair of entries fits unless the count's halves reach
  // the capacity's. This takes an equality in place of an adder.
  assign pair_at_cap_o = fresh_q ? (cap_i[DATA_W-1:1] == '0) : pair_at_cap_q;

  // place the entry, push the word once it is full
  always_comb begin
    word_d = word_q;
    slot_d = slot_q;
    count_d = count_q;
    count_wrap = 1'b0;
    queue_push = 1'b0;
    if (accept) begin
      if (wide_i) begin
        word_d[slot_q[0]*DATA_W+:DATA_W] = entry_data_i;
      end else begin
        word_d[slot_q*HALF_W+:HALF_W] = entry_data_i[HALF_W-1:0];
      end
      count_d = count_plus_one;
      count_wrap = low_plus_one[COUNT_LOW_W];
      slot_d = slot_q + 1'b1;
      if (last_slot) begin
        queue_push = 1'b1;
        slot_d = '0;
      end
    end else if (partial_push) begin
      queue_push = 1'b1;
      slot_d = '0;
    end
    queue_data = word_d;
    if (whole_valid_i) begin
      queue_push = 1'b1;
      queue_data = whole_data_i;
      count_d = count_plus_two;
      count_wrap = low_plus_two[COUNT_LOW_W];
    end
    if (queue_push) begin
      word_d = '0;
    end
    if (flush_i) begin
      word_d  = '0;
      slot_d  = '0;
      count_d = '0;
    end
  end

  // The count's upper half and that half plus one are both registered, so an increment is a
  // carry chain of the lower half and a select.
  assign low_plus_one = {1'b0, count_q[COUNT_LOW_W-1:0]} + 1'b1;
  assign low_plus_two = {1'b0, count_q[COUNT_LOW_W-1:0]} + (COUNT_LOW_W + 1)'(2);
  assign count_plus_one = {
    low_plus_one[COUNT_LOW_W] ? high_next_q : count_q[DATA_W-1:COUNT_LOW_W],
    low_plus_one[COUNT_LOW_W-1:0]
  };
  assign count_plus_two = {
    low_plus_two[COUNT_LOW_W] ? high_next_q : count_q[DATA_W-1:COUNT_LOW_W],
    low_plus_two[COUNT_LOW_W-1:0]
  };

  always_comb begin
    high_next_d = high_next_q;
    if (count_wrap) begin
      high_next_d = high_next_q + 1'b1;
    end
    if (flush_i) begin
      high_next_d = COUNT_HIGH_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      slot_q <= '0;
      count_q <= '0;
      high_next_q <= COUNT_HIGH_W'(1);
    end else begin
      word_q <= word_d;
      slot_q <= slot_d;
      count_q <= count_d;
      high_next_q <= high_next_d;
    end
  end

  // capacity flags of the next cycle
  // The sums are compared bit by bit, with each bit's carry taken from the bits below it as
  // the compare requires them, so that no carry chain lies between the count and the flags.
  function automatic logic sum_equals(input logic [DATA_W-1:0] a, input logic [DATA_W-1:0] b,
                                      input logic [DATA_W-1:0] sum);
    logic [DATA_W-1:0] carry;
    carry = '0;
    carry[DATA_W-1:1] = (a[DATA_W-2:0] & b[DATA_W-2:0])
        | ((a[DATA_W-2:0] | b[DATA_W-2:0]) & ~sum[DATA_W-2:0]);
    return (a ^ b ^ sum) == carry;
  endfunction

  // for the pair flag, bit 0 of the sum stands in for the capacity's
  always_comb begin
    at_cap_d = count_q == cap_i;
    pair_at_cap_d = count_q[DATA_W-1:1] == cap_i[DATA_W-1:1];
    if (whole_valid_i) begin
      at_cap_d = sum_equals(count_q, DATA_W'(2), cap_i);
      pair_at_cap_d = sum_equals(count_q, DATA_W'(2), {cap_i[DATA_W-1:1], count_q[0]});
    end else if (accept) begin
      at_cap_d = sum_equals(count_q, DATA_W'(1), cap_i);
      pair_at_cap_d = sum_equals(count_q, DATA_W'(1), {cap_i[DATA_W-1:1], !count_q[0]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      at_cap_q <= 1'b0;
      pair_at_cap_q <= 1'b0;
    end else begin
      fresh_q <= flush_i || (fresh_q && !accept && !whole_valid_i);
      at_cap_q <= at_cap_d;
      pair_at_cap_q <= pair_at_cap_d;
    end
  end

  fb_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (queue_push),
      .in_data_i  (queue_data),
      .in_ready_o (queue_ready),
      .out_valid_o(word_valid_o),
      .out_data_o (word_data_o),
      .out_ready_i(word_pop_i),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign drained_o = (slot_q == '0) && !word_valid_o;
  assign count_o   = count_q;

  // elements in appended words
  // An append adds a word's elements, at most up to the count. The count covers every full
  // word by then, and the last, partly filled word is pushed only after the count is final.
  logic [DATA_W-1:0] appended_q;
  logic [  DATA_W:0] appended_sum;
  logic [DATA_W-1:0] appended_next;

  assign appended_sum  = {1'b0, appended_q} + (DATA_W + 1)'(wide_i ? 2 : 4);
  assign appended_next = (appended_sum < {1'b0, count_q}) ? appended_sum[DATA_W-1:0] : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended_q <= '0;
    end else if (flush_i) begin
      appended_q <= '0;
    end else if (append_i) begin
      appended_q <= appended_next;
    end
  end

  assign appended_o = appended_q;

  `FB_ASSERT(push_has_room, queue_push |-> queue_ready)
  `FB_ASSERT(whole_alone, whole_valid_i |-> !entry_valid_i && slot_q == '0 && !close_i)
  `FB_ASSERT(close_without_entries, close_i |-> !entry_valid_i)
  `FB_ASSERT(entry_within_cap, accept |-> !at_cap_o)
  `FB_ASSERT(fresh_count_zero, fresh_q |-> count_q == '0)
  `FB_ASSERT(high_next_exact, high_next_q == count_q[DATA_W-1:COUNT_LOW_W] + 1'b1)
  `FB_ASSERT(at_cap_ahead, fresh_q || $stable(cap_i) |-> at_cap_o == (count_q == cap_i))
  `FB_ASSERT(pair_at_cap_ahead, fresh_q || $stable(cap_i)
                                |-> pair_at_cap_o == (count_q[DATA_W-1:1] == cap_i[DATA_W-1:1]))
  `FB_ASSERT(appended_within_count, appended_q <= count_q)

endmodule
