`timescale 1ns / 1ps

`include "fb_assert.svh"

// register events that meet in one cycle, as the interface's table of meeting requests lists them
module fb_regs_cov
  import fb_pkg::*;
  import fb_cmd_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [REG_ADDR_W-1:0]                 s_axil_awaddr_i,
    input logic                                  s_axil_wvalid_i,
    input logic                                  s_axil_wready_o,
    input logic                                  s_axil_arvalid_i,
    input logic                                  s_axil_arready_o,
    input logic [           1:0][RING_IDX_W-1:0] ring_head_i,
    input logic [  INT_BITS-1:0]                 int_set_i
);

  logic                       write_fire;
  logic [1:0][RING_IDX_W-1:0] head_q;
  logic                       head_moved;

  assign write_fire = s_axil_wvalid_i && s_axil_wready_o;
  assign head_moved = ring_head_i != head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_q <= '0;
    else head_q <= ring_head_i;
  end

  `FB_COVER(reg_w1c_with_set, write_fire && s_axil_awaddr_i == REG_INT_STATUS && int_set_i != '0)
  `FB_COVER(reg_doorbell_with_head, write_fire && s_axil_awaddr_i inside {REG_NQ_TAIL, REG_UQ_TAIL} && head_moved)
  `FB_COVER(reg_read_with_write, write_fire && s_axil_arvalid_i && s_axil_arready_o)

endmodule
