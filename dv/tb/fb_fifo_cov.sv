`timescale 1ns / 1ps

`include "fb_assert.svh"

// a FIFO that refuses a push because it holds DEPTH entries
module fb_fifo_cov #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               flush_i,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic [COUNT_W-1:0] count_o
);

  `FB_COVER(fifo_full, !flush_i && in_valid_i && !in_ready_o && count_o == COUNT_W'(DEPTH))

endmodule
