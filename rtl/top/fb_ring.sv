`include "fb_assert.svh"

module fb_ring
  import fb_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic      [NUM_CLUSTERS-1:0]                 flush_i,
  input  logic      [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_valid_i,
  input  fb_token_t [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_token_i,
  output logic      [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_ready_o,
  output logic      [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_valid_o,
  output fb_token_t [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_token_o,
  input  logic      [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_ready_i
);

  localparam int unsigned UP = 0;
  localparam int unsigned DOWN = NUM_RING_LANES;

  // the flush reaches the links with the cluster units
  logic [NUM_CLUSTERS-1:0] flush_in_q;
  logic [NUM_CLUSTERS-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_in_q <= '0;
      flush_q <= '0;
    end else begin
      flush_in_q <= flush_i;
      flush_q <= flush_in_q;
    end
  end

  // the links between c and c + 1, one per direction; the ring closes from cluster 3 to 0
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_pair
    localparam int unsigned ABOVE = (c + 1) % NUM_CLUSTERS;

    // a link is emptied by a flush of either end
    logic flush;
    assign flush = flush_q[c] || flush_q[ABOVE];

    fb_ring_link #(
      .LANES(NUM_RING_LANES)
    ) u_up (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (depart_valid_i[c][UP+:NUM_RING_LANES]),
      .in_token_i (depart_token_i[c][UP+:NUM_RING_LANES]),
      .in_ready_o (depart_ready_o[c][UP+:NUM_RING_LANES]),
      .out_valid_o(arrive_valid_o[ABOVE][UP+:NUM_RING_LANES]),
      .out_token_o(arrive_token_o[ABOVE][UP+:NUM_RING_LANES]),
      .out_ready_i(arrive_ready_i[ABOVE][UP+:NUM_RING_LANES])
    );

    fb_ring_link #(
      .LANES(NUM_RING_LANES)
    ) u_down (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (depart_valid_i[ABOVE][DOWN+:NUM_RING_LANES]),
      .in_token_i (depart_token_i[ABOVE][DOWN+:NUM_RING_LANES]),
      .in_ready_o (depart_ready_o[ABOVE][DOWN+:NUM_RING_LANES]),
      .out_valid_o(arrive_valid_o[c][DOWN+:NUM_RING_LANES]),
      .out_token_o(arrive_token_o[c][DOWN+:NUM_RING_LANES]),
      .out_ready_i(arrive_ready_i[c][DOWN+:NUM_RING_LANES])
    );
  end

`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT_KNOWN(flush_known, flush_i)
  `FB_ASSERT(flush_latency, ##CTL_LATENCY flush_q == $past(flush_i, CTL_LATENCY))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
