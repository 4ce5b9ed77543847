`include "fb_assert.svh"

module fb_scanner_out
  import fb_pkg::*;
#(
    parameter int unsigned N_OUT = 2
) (
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  flush_i,
    input  logic                  crd_stream_i,
    input  logic      [N_OUT-1:0] push_i,
    input  fb_token_t [N_OUT-1:0] token_i,
    output logic      [N_OUT-1:0] ready_o,
    output logic      [N_OUT-1:0] out_valid_o,
    output fb_token_t [N_OUT-1:0] out_token_o,
    input  logic      [N_OUT-1:0] out_ready_i
);

  // output registers
  for (genvar o = 0; o < N_OUT; o++) begin : gen_out
    fb_skid #(
        .WIDTH(TOKEN_W)
    ) u_out_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (push_i[o]),
        .in_data_i  (token_i[o]),
        .in_ready_o (ready_o[o]),
        .out_valid_o(out_valid_o[o]),
        .out_data_o (out_token_o[o]),
        .out_ready_i(out_ready_i[o])
    );

    `FB_ASSERT_STABLE(out_held, out_valid_o[o], out_ready_i[o] || flush_i, out_token_o[o])
    `FB_ASSERT_KNOWN(out_valid_known, out_valid_o[o])
    `FB_ASSERT(push_has_room, push_i[o] |-> ready_o[o])
  end

`ifdef FB_ASSERTIONS_ON
  // stream invariants
  for (genvar o = 0; o < N_OUT; o++) begin : gen_stream_check
    logic seen_q;
    logic done_q;
    logic prev_stop_q;
    logic [1:0] prev_level_q;
    logic take;
    logic high_stop;
    logic [1:0] level;
    fb_ctl_e ctl;

    assign take = out_valid_o[o] && out_ready_i[o];
    assign ctl = out_token_o[o].ctl;
    assign level = fb_stop_level(ctl);
    assign high_stop = fb_is_stop(ctl) && (level != 2'd0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q <= 1'b0;
        done_q <= 1'b0;
        prev_stop_q <= 1'b0;
        prev_level_q <= '0;
      end else if (flush_i) begin
        seen_q <= 1'b0;
        done_q <= 1'b0;
        prev_stop_q <= 1'b0;
      end else if (take) begin
        seen_q <= 1'b1;
        done_q <= ctl == CTL_DONE;
        prev_stop_q <= fb_is_stop(ctl);
        prev_level_q <= level;
      end
    end

    // a stop above S0 follows a stop at most one level below it
    `FB_ASSERT(stop_nested,
               take && high_stop |-> !seen_q || (prev_stop_q && prev_level_q + 2'd1 >= level),
               clk_i, rst_ni && !flush_i)
    `FB_ASSERT(nothing_after_done, take |-> !done_q, clk_i, rst_ni && !flush_i)
    `FB_ASSERT(no_reserved, take |-> ctl != CTL_RSVD, clk_i, rst_ni && !flush_i)
  end

  // coordinates on out0 increase within a fiber
  logic crd_prev_data_q;
  logic [DATA_W-1:0] crd_prev_q;
  logic crd_take;

  assign crd_take = out_valid_o[0] && out_ready_i[0] && crd_stream_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_prev_data_q <= 1'b0;
      crd_prev_q <= '0;
    end else if (flush_i) begin
      crd_prev_data_q <= 1'b0;
    end else if (crd_take) begin
      crd_prev_data_q <= out_token_o[0].ctl == CTL_DATA;
      crd_prev_q <= out_token_o[0].data;
    end
  end

  `FB_ASSERT(
      crd_increasing,
      crd_take && out_token_o[0].ctl == CTL_DATA && crd_prev_data_q |-> out_token_o[0].data > crd_prev_q,
      clk_i, rst_ni && !flush_i)
`endif

endmodule
