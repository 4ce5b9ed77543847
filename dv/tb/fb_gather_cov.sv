`timescale 1ns / 1ps

// tokens and waits at the two DMA gather inputs of one crossbar
module fb_gather_xbar_cov
  import fb_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input logic      [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel_i,
    input logic      [XBAR_DSTS-1:0]                 dst_valid_o,
    input fb_token_t [XBAR_DSTS-1:0]                 dst_token_o,
    input logic      [XBAR_DSTS-1:0]                 dst_ready_i
);

  covergroup cg_gather_token with function sample (int input_index, int ctl);
    option.per_instance = 1;
    input_cp: coverpoint input_index {bins input0 = {0}; bins input1 = {1};}
    ctl_cp: coverpoint ctl {
      bins data = {CTL_DATA};
      bins empty_reference = {CTL_EMPTY};
      bins done = {CTL_DONE};
      bins stop = {[CTL_S0 : CTL_S3]};
    }
    input_x_ctl: cross input_cp, ctl_cp;
  endgroup

  // a reference held over 1000 cycles waits for room in its region: tags free within a round
  // trip of the memory, so only a full region holds it that long
  covergroup cg_gather_wait with function sample (longint unsigned cycles);
    option.per_instance = 1;
    wait_cp: coverpoint cycles {
      bins short_wait = {[1 : 15]};
      bins long_wait = {[16 : 999]};
      bins region_full = {[1000 : $]};
    }
  endgroup

  cg_gather_token token_cg = new();
  cg_gather_wait  wait_cg = new();

  longint unsigned wait_run[NUM_GATHERS];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      foreach (wait_run[g]) wait_run[g] = 0;
    end else begin
      for (int g = 0; g < NUM_GATHERS; g++) begin
        automatic int d = DST_GATHER + g;
        if (sel_i[d] >= XBAR_SRCS) continue;
        if (dst_valid_o[d] && dst_ready_i[d]) token_cg.sample(g, int'(dst_token_o[d].ctl));
        if (dst_valid_o[d] && !dst_ready_i[d]) begin
          wait_run[g]++;
          if (wait_run[g] > fb_tb_pkg::gather_wait_max) fb_tb_pkg::gather_wait_max = wait_run[g];
        end else if (wait_run[g] != 0) begin
          wait_cg.sample(wait_run[g]);
          wait_run[g] = 0;
        end
      end
    end
  end

endmodule

// where each gather row lands in its circular region, from the row reads seen on AR
module fb_gather_row_cov;

  covergroup cg_gather_row with function sample (int place);
    option.per_instance = 1;
    place_cp: coverpoint place {
      bins inside_region = {0};
      bins ends_at_region_end = {1};
      bins wraps_at_region_end = {2};
    }
  endgroup

  cg_gather_row row_cg = new();

endmodule
