`include "fb_assert.svh"

module fb_scanner_out
  import fb_pkg::*;
#(
    parameter int unsigned N_OUT = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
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

    fb_stream_check #(
        .CRD_STREAM (o == 0),
        .CHECK_ORDER(1'b0)
    ) u_out_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(out_valid_o[o]),
        .ready_i(out_ready_i[o]),
        .token_i(out_token_o[o])
    );

    `FB_ASSERT_KNOWN(out_valid_known, out_valid_o[o])
    `FB_ASSERT(push_has_room, push_i[o] |-> ready_o[o])
  end

  // out0 is checked as a coordinate stream, because it is only pushed outside lookup mode
  `FB_ASSERT(crd_push_in_crd_mode, push_i[0] |-> crd_stream_i)

endmodule
