`timescale 1ns / 1ps

module fb_ring_xbar_cov
  import fb_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic                                 flush_i,
  input logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel_i,
  input logic [XBAR_SRCS-1:0]                 src_valid_i,
  input logic [XBAR_SRCS-1:0]                 src_ready_o,
  input logic [XBAR_DSTS-1:0]                 dst_valid_o,
  input logic [XBAR_DSTS-1:0]                 dst_ready_i
);

  // a ring inject destination held with ready low, and whether the cluster moved other tokens
  covergroup cg_ring_stall with function sample (longint unsigned cycles, bit others_moved);
    option.per_instance = 1;
    stall_cp: coverpoint cycles {bins over_1000 = {[1001 : $]};}
    moved_cp: coverpoint others_moved {bins others_moved = {1};}
    stall_x_moved: cross stall_cp, moved_cp;
  endgroup

  cg_ring_stall ring_stall_cg = new();

  longint unsigned run[RING_LANES];
  longint unsigned moved[RING_LANES];

  // tokens that enter and leave each lane, summed over the clusters
  always @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
      for (int l = 0; l < RING_LANES; l++) begin
        if (dst_valid_o[DST_RING+l] && dst_ready_i[DST_RING+l]) fb_tb_pkg::ring_injected[l]++;
        if (src_valid_i[SRC_RING+l] && src_ready_o[SRC_RING+l]) fb_tb_pkg::ring_ejected[l]++;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      foreach (run[l]) begin
        run[l] = 0;
        moved[l] = 0;
      end
    end else begin
      automatic int fired = 0;
      for (int d = 0; d < XBAR_DSTS; d++) begin
        if (dst_valid_o[d] && dst_ready_i[d] && !(d >= DST_RING && d < DST_RING + RING_LANES)) fired++;
      end
      for (int l = 0; l < RING_LANES; l++) begin
        if (sel_i[DST_RING+l] < XBAR_SRCS && dst_valid_o[DST_RING+l] && !dst_ready_i[DST_RING+l]) begin
          run[l]++;
          moved[l] += fired;
          if (run[l] > fb_tb_pkg::ring_wait_max) begin
            fb_tb_pkg::ring_wait_max = run[l];
            fb_tb_pkg::ring_wait_moved = moved[l];
          end
        end else if (run[l] > 0) begin
          if (run[l] > 1000) ring_stall_cg.sample(run[l], moved[l] > 0);
          run[l] = 0;
          moved[l] = 0;
        end
      end
    end
  end

endmodule
