`include "fb_assert.svh"

module fb_stream_check
  import fb_pkg::*;
#(
    parameter bit CRD_STREAM  = 1'b0,
    // cleared where coordinates come from memory unchecked, as their order holds only for
    // well-formed tensors
    parameter bit CHECK_ORDER = 1'b1,
    // cleared at a union's outputs, where two streams without stops give two elements that the
    // next unit reports
    parameter bit FLAT_SINGLE = 1'b1
) (
    input logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic      flush_i,
    input logic      valid_i,
    input logic      ready_i,
    input fb_token_t token_i
);

`ifdef FB_ASSERTIONS_ON
  localparam int unsigned LEVEL_W = 3;

  fb_ctl_e last_ctl_q;
  logic    started_q;
  logic    stopped_q;
  logic    several_q;
  logic    fire;
  fb_ctl_e ctl;
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] last_level;

  assign fire = valid_i && ready_i;
  assign ctl = token_i.ctl;

  // one bit wider than a stop level, so that S3 plus one does not wrap
  assign level = {1'b0, fb_stop_level(ctl)};
  assign last_level = {1'b0, fb_stop_level(last_ctl_q)};

  // last token taken since reset or flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ctl_q <= CTL_DONE;
      started_q  <= 1'b0;
      stopped_q  <= 1'b0;
      several_q  <= 1'b0;
    end else if (flush_i) begin
      started_q <= 1'b0;
      stopped_q <= 1'b0;
      several_q <= 1'b0;
    end else if (fire) begin
      last_ctl_q <= ctl;
      started_q  <= 1'b1;
      stopped_q  <= stopped_q || fb_is_stop(ctl);
      several_q  <= several_q || started_q;
    end
  end

  // handshake
  `FB_ASSERT_STABLE(handshake_stable, valid_i, ready_i || flush_i, token_i)

  // stream structure
  `FB_ASSERT(no_reserved, fire |-> ctl != CTL_RSVD)
  `FB_ASSERT(nothing_after_done, fire |-> !started_q || last_ctl_q != CTL_DONE)
  `FB_ASSERT(stop_nested, fire && fb_is_stop(ctl) && ctl != CTL_S0 && started_q |-> fb_is_stop(
                          last_ctl_q) && last_level + LEVEL_W'(1) >= level)

  // a done after an element closes a stream that holds that element alone
  `FB_ASSERT(done_after_stop, fire && ctl == CTL_DONE && started_q |-> fb_is_stop(last_ctl_q
                              ) || !stopped_q && (!several_q || !FLAT_SINGLE))

  // coordinate order within a fiber
  if (CRD_STREAM && CHECK_ORDER) begin : gen_crd_check
    logic [DATA_W-1:0] last_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_data_q <= '0;
      end else if (fire) begin
        last_data_q <= token_i.data;
      end
    end

    `FB_ASSERT(crd_increasing,
               fire && ctl == CTL_DATA && started_q && last_ctl_q == CTL_DATA |->
               token_i.data > last_data_q)
  end
`endif

endmodule
