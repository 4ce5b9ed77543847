`include "fb_assert.svh"

module fb_scanner_bv
  import fb_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = DATA_W,
    parameter int unsigned WORD_BITS = BV_WORD_BITS,
    parameter int unsigned DIM_MAX = BV_DIM_MAX
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    flush_i,
    input  logic                    enable_i,
    input  logic [      DATA_W-1:0] dim_i,
    input  logic                    word_valid_i,
    input  logic [   WORD_BITS-1:0] word_data_i,
    input  logic                    word_err_i,
    output logic                    word_pop_o,
    input  logic                    stuck_i,
    input  logic                    need_i,
    input  logic                    last_i,
    input  logic                    take_i,
    output logic                    bit_valid_o,
    output logic [      DATA_W-1:0] crd_o,
    output logic                    close_o,
    output logic                    cut_o,
    output logic [WORD_INDEX_W-1:0] cut_left_o,
    output logic                    err_o
);

  localparam int unsigned BIT_INDEX_W = $clog2(WORD_BITS);
  localparam int unsigned FIBER_WORD_W = $clog2(DIM_MAX / WORD_BITS) + 1;

  // level shape, settled long before the first mask word arrives
  logic [FIBER_WORD_W-1:0] last_word_q;
  logic [WORD_BITS-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= '0;
      tail_q <= '0;
    end else begin
      last_word_q <= dim_i[BIT_INDEX_W+:FIBER_WORD_W] - FIBER_WORD_W'(dim_i[BIT_INDEX_W-1:0] == '0);
      tail_q <= (dim_i[BIT_INDEX_W-1:0] == '0) ? '1
          : ~({WORD_BITS{1'b1}} << dim_i[BIT_INDEX_W-1:0]);
    end
  end

  // head word, with the bits already emitted cleared
  logic word_valid_q;
  logic word_err_q;
  logic [WORD_BITS-1:0] mask_q;
  logic [FIBER_WORD_W-1:0] word_q;
  logic [FIBER_WORD_W-1:0] next_word_q;

  // lowest set bit, by a prefix OR
  logic [WORD_BITS-1:0] below;
  logic [WORD_BITS-1:0] lowest;
  logic [WORD_BITS-1:0] rest;
  logic [BIT_INDEX_W-1:0] bit_index;

  always_comb begin
    below = mask_q;
    for (int s = 1; s < WORD_BITS; s = s * 2) begin
      below = below | (below << s);
    end
    below  = below << 1;
    lowest = mask_q & ~below;
    rest   = mask_q & below;
    for (int j = 0; j < BIT_INDEX_W; j++) begin
      bit_index[j] = 1'b0;
      for (int b = 0; b < WORD_BITS; b++) begin
        if (((b >> j) & 1) == 1) begin
          bit_index[j] = bit_index[j] | lowest[b];
        end
      end
    end
  end

  logic more;
  logic blank;
  logic past_dim;
  logic poisoned;
  logic word_done;
  logic fiber_end;
  logic load;

  assign more = next_word_q <= last_word_q;
  assign blank = mask_q == '0;
  assign past_dim = (word_q == last_word_q) && !blank && ((mask_q & tail_q) == '0);
  assign poisoned = word_valid_q && word_err_q;

  assign bit_valid_o = word_valid_q && !word_err_q && !blank && !past_dim;
  assign crd_o = DATA_W'({word_q, bit_index});

  // A word is done when its last wanted bit leaves or when it holds no bit.
  // The fiber ends with its n-th bit, and its words still unread are cut.
  assign word_done = word_valid_q && !word_err_q && (blank || (take_i && rest == '0));
  assign fiber_end = take_i && last_i;
  assign load = enable_i && word_valid_i && more && !fiber_end && (!word_valid_q || word_done);
  assign word_pop_o = load;

  assign close_o = fiber_end;
  assign cut_o = fiber_end && more;
  assign cut_left_o = WORD_INDEX_W'(last_word_q - next_word_q) + 1'b1;

  // fewer set bits than the pair gives, a bit at or above DIM, or a word past the region
  assign err_o = need_i && (poisoned || (word_valid_q && past_dim)
      || (!word_valid_q && (!more || stuck_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_err_q <= 1'b0;
      word_q <= '0;
      next_word_q <= '0;
    end else if (flush_i) begin
      word_valid_q <= 1'b0;
      word_err_q   <= 1'b0;
      next_word_q  <= '0;
    end else if (fiber_end) begin
      word_valid_q <= 1'b0;
      next_word_q  <= '0;
    end else if (load) begin
      word_valid_q <= 1'b1;
      word_err_q <= word_err_i;
      word_q <= next_word_q;
      next_word_q <= next_word_q + 1'b1;
    end else if (word_done) begin
      word_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      mask_q <= word_data_i;
    end else if (take_i) begin
      mask_q <= rest;
    end
  end

  `FB_ASSERT(take_has_bit, take_i |-> bit_valid_o)
  `FB_ASSERT(take_needed, take_i |-> need_i)
  `FB_ASSERT(pop_has_word, word_pop_o |-> word_valid_i)
  `FB_ASSERT_ONEHOT0(lowest_onehot, lowest)

`ifdef FB_ASSERTIONS_ON
  // coordinates rise within a fiber, and a good fiber carries exactly n of them
  logic [DATA_W-1:0] prev_crd_q;
  logic started_q;
  logic [DATA_W-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_crd_q <= '0;
      started_q <= 1'b0;
      taken_q <= '0;
    end else if (flush_i || fiber_end) begin
      started_q <= 1'b0;
      taken_q   <= '0;
    end else if (take_i) begin
      prev_crd_q <= crd_o;
      started_q <= 1'b1;
      taken_q <= taken_q + 1'b1;
    end
  end

  `FB_ASSERT(crd_rising, take_i && started_q |-> crd_o > prev_crd_q)
  `FB_ASSERT(crd_below_dim, take_i |-> crd_o < dim_i)
  `FB_ASSERT(word_in_fiber, word_valid_q |-> word_q <= last_word_q)
`endif

endmodule
