`include "fb_assert.svh"

module fb_scanner_bv_props
  import fb_pkg::*;
#(
    parameter int unsigned WORD_BITS = 8,
    parameter int unsigned DIM_MAX   = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic [   DATA_W-1:0] dim_i,
    input logic                 word_valid_i,
    input logic [WORD_BITS-1:0] word_data_i,
    input logic                 start_i,
    input logic [          2:0] count_i,
    input logic                 take_en_i
);

  localparam int unsigned WORD_INDEX_W = 8;

  logic bit_valid;
  logic [DATA_W-1:0] crd;
  logic word_pop;
  logic close;
  logic cut;
  logic [WORD_INDEX_W-1:0] cut_left;
  logic err;
  logic need;
  logic last;
  logic take;

  fb_scanner_bv #(
      .WORD_INDEX_W(WORD_INDEX_W),
      .WORD_BITS   (WORD_BITS),
      .DIM_MAX     (DIM_MAX)
  ) u_bv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .enable_i    (1'b1),
      .dim_i       (dim_i),
      .word_valid_i(word_valid_i),
      .word_data_i (word_data_i),
      .word_err_i  (1'b0),
      .word_pop_o  (word_pop),
      .stuck_i     (1'b0),
      .need_i      (need),
      .last_i      (last),
      .take_i      (take),
      .bit_valid_o (bit_valid),
      .crd_o       (crd),
      .close_o     (close),
      .cut_o       (cut),
      .cut_left_o  (cut_left),
      .err_o       (err)
  );

  // emitter: a fiber of count_i tokens, one taken whenever a bit is offered and take_en_i is set
  logic [2:0] left_q;

  assign need = left_q != '0;
  assign last = left_q == 3'd1;
  assign take = need && bit_valid && take_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else if (flush_i) begin
      left_q <= '0;
    end else if (take) begin
      left_q <= left_q - 1'b1;
    end else if (!need && start_i) begin
      left_q <= count_i;
    end
  end

  // previous coordinate of the fiber
  logic in_fiber_q;
  logic [DATA_W-1:0] prev_crd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fiber_q <= 1'b0;
      prev_crd_q <= '0;
    end else if (flush_i || (take && last)) begin
      in_fiber_q <= 1'b0;
    end else if (take) begin
      in_fiber_q <= 1'b1;
      prev_crd_q <= crd;
    end
  end

`ifdef FORMAL
  // start in reset, with a fixed dimension
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (dim_i >= 1 && dim_i <= DIM_MAX);
  end

  dim_stable :
  assume property (@(posedge clk_i) !started_q || dim_i == $past(dim_i));

  // proof obligations
  crd_rising :
  assert property (@(posedge clk_i) !rst_ni || !(take && in_fiber_q) || crd > prev_crd_q);
  crd_below_dim :
  assert property (@(posedge clk_i) !rst_ni || !take || crd < dim_i);

  // reachability
  last_word_bit :
  cover property (@(posedge clk_i) rst_ni && take && last && in_fiber_q && crd == dim_i - 1'b1 && dim_i > WORD_BITS * 2);
`endif

  // the same obligations in simulation
  `FB_ASSERT(crd_rising_sva, take && in_fiber_q |-> crd > prev_crd_q)
  `FB_ASSERT(crd_below_dim_sva, take |-> crd < dim_i)

endmodule
