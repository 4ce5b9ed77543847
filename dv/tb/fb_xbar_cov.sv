`timescale 1ns / 1ps

`include "fb_assert.svh"

module fb_xbar_cov
  import fb_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input logic      [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel_i,
    input logic      [XBAR_SRCS-1:0]                 src_valid_i,
    input fb_token_t [XBAR_SRCS-1:0]                 src_token_i,
    input logic      [XBAR_SRCS-1:0]                 src_ready_o,
    input logic      [XBAR_DSTS-1:0]                 dst_valid_o,
    input fb_token_t [XBAR_DSTS-1:0]                 dst_token_o,
    input logic      [XBAR_DSTS-1:0]                 dst_ready_i
);

  typedef enum int {
    IN_SCANNER,
    IN_WRITER_CRD,
    IN_WRITER_VAL,
    IN_ISECT_CRD,
    IN_ISECT_REF,
    IN_REPEAT,
    IN_DROP,
    IN_VALUE,
    IN_REDUCER,
    IN_OTHER
  } fb_input_kind_e;

  function automatic fb_input_kind_e input_kind(int unsigned d);
    if (d < DST_WRITER) return IN_SCANNER;
    if (d < DST_ISECT) return ((d - DST_WRITER) % 2 == 0) ? IN_WRITER_CRD : IN_WRITER_VAL;
    if (d < DST_REPEAT) return ((d - DST_ISECT) % 2 == 0) ? IN_ISECT_CRD : IN_ISECT_REF;
    if (d < DST_DROP) return IN_REPEAT;
    if (d < DST_VALUE) return IN_DROP;
    if (d < DST_REDUCER) return IN_VALUE;
    if (d < DST_MERGE) return IN_REDUCER;
    return IN_OTHER;
  endfunction

  function automatic logic is_coord_src(int unsigned s);
    return s inside {SRC_SCANNER + 0, SRC_SCANNER + 2, SRC_SCANNER + 4, SRC_SCANNER + 6,
                     SRC_ISECT + 0, SRC_ISECT + 3, SRC_DROP + 0, SRC_DROP + 1};
  endfunction

  // control code at each kind of primitive input
  covergroup cg_token_in with function sample (int kind, int ctl);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins scanner = {IN_SCANNER};
      bins writer_crd = {IN_WRITER_CRD};
      bins writer_val = {IN_WRITER_VAL};
      bins isect_crd = {IN_ISECT_CRD};
      bins isect_ref = {IN_ISECT_REF};
      bins repeater = {IN_REPEAT};
      bins dropper = {IN_DROP};
      bins value_unit = {IN_VALUE};
      bins reducer = {IN_REDUCER};
    }
    ctl_cp: coverpoint ctl {
      bins data = {CTL_DATA};
      bins empty = {CTL_EMPTY};
      bins done = {CTL_DONE};
      bins reserved = {CTL_RSVD};
      bins s0 = {CTL_S0};
      bins s1 = {CTL_S1};
      bins s2 = {CTL_S2};
      bins s3 = {CTL_S3};
    }
    kind_x_ctl: cross kind_cp, ctl_cp;
  endgroup

  // a stop directly after a stop on one stream, as empty fibers give
  covergroup cg_stop_pair with function sample (int first, int second);
    option.per_instance = 1;
    first_cp: coverpoint first {bins s0 = {0}; bins s1 = {1}; bins s2 = {2}; bins s3 = {3};}
    second_cp: coverpoint second {bins s0 = {0}; bins s1 = {1}; bins s2 = {2}; bins s3 = {3};}
    first_x_second: cross first_cp, second_cp;
  endgroup

  // a union's EMPTY on each side, and an input with no coordinate for its whole stream
  covergroup cg_union with function sample (int side, bit whole_level);
    option.per_instance = 1;
    side_cp: coverpoint side {bins side0 = {0}; bins side1 = {1};}
    level_cp: coverpoint whole_level {bins one_fiber = {0}; bins whole_level = {1};}
    side_x_level: cross side_cp, level_cp;
  endgroup

  // cycles a fork branch held its token with ready low
  covergroup cg_fork with function sample (int branches, longint unsigned stall);
    option.per_instance = 1;
    branches_cp: coverpoint branches {bins two = {2}; bins three = {3}; bins more = {[4 : $]};}
    stall_cp: coverpoint stall {
      bins short_stall = {[1 : 99]}; bins long_stall = {[100 : 1000]}; bins over_1000 = {[1001 : $]};
    }
  endgroup

  cg_token_in      token_in_cg = new();
  cg_stop_pair     stop_pair_cg = new();
  cg_union         union_cg = new();
  cg_fork          fork_cg = new();

  int unsigned     branches             [ XBAR_SRCS];
  bit              last_stop            [ XBAR_SRCS];
  int unsigned     last_level           [ XBAR_SRCS];
  longint unsigned stall_run            [ XBAR_DSTS];
  int unsigned     union_crd            [NUM_ISECTS] [2];
  bit              union_done           [NUM_ISECTS] [2];
  bit              union_empty          [NUM_ISECTS] [2];
  logic            max_crd;
  bit              stalls_open;

  function automatic void close_streams();
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (stall_run[d] > 0 && sel_i[d] < XBAR_SRCS) fork_cg.sample(branches[sel_i[d]], stall_run[d]);
      stall_run[d] = 0;
    end
    for (int u = 0; u < NUM_ISECTS; u++) begin
      for (int side = 0; side < 2; side++) begin
        if (union_done[u][0] && union_done[u][1] && union_empty[u][side] && union_crd[u][side] == 0 &&
            union_crd[u][1-side] > 0) begin
          union_cg.sample(side, 1);
        end
      end
      union_crd[u]   = '{0, 0};
      union_done[u]  = '{0, 0};
      union_empty[u] = '{0, 0};
    end
    foreach (last_stop[s]) last_stop[s] = 0;
    stalls_open = 0;
  endfunction

  // covergroups on every token are slow in simulation, so each bin of the token and stop covergroups
  // is sampled once, on its first hit in this crossbar
  bit token_seen[IN_OTHER+1][8];
  bit stop_seen[STOP_LEVELS][STOP_LEVELS];

  logic [XBAR_SRCS-1:0] src_fire;
  logic [XBAR_DSTS-1:0] dst_fire;
  logic [XBAR_DSTS-1:0] dst_stall;
  logic [XBAR_DSTS-1:0] fork_dst;

  assign src_fire  = src_valid_i & src_ready_o;
  assign dst_fire  = dst_valid_o & dst_ready_i;
  assign dst_stall = dst_valid_o & ~dst_ready_i & fork_dst;

  always_comb begin
    int unsigned count[XBAR_SRCS];
    foreach (count[s]) count[s] = 0;
    for (int d = 0; d < XBAR_DSTS; d++) if (sel_i[d] < XBAR_SRCS) count[sel_i[d]]++;
    foreach (count[s]) branches[s] = count[s];
    for (int d = 0; d < XBAR_DSTS; d++) fork_dst[d] = (sel_i[d] < XBAR_SRCS) && count[sel_i[d]] >= 2;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_crd = 1'b0;
      foreach (stall_run[d]) stall_run[d] = 0;
      foreach (last_stop[s]) last_stop[s] = 0;
      for (int u = 0; u < NUM_ISECTS; u++) begin
        union_crd[u]   = '{0, 0};
        union_done[u]  = '{0, 0};
        union_empty[u] = '{0, 0};
      end
    end else if (flush_i) begin
      close_streams();
    end else begin
      max_crd = 1'b0;

      // sources
      if (src_fire != '0) begin
        for (int s = 0; s < XBAR_SRCS; s++) begin
          if (src_fire[s]) begin
            automatic fb_token_t t = src_token_i[s];
            if (fb_is_stop(t.ctl) && last_stop[s] && !stop_seen[last_level[s]][fb_stop_level(t.ctl)]) begin
              stop_seen[last_level[s]][fb_stop_level(t.ctl)] = 1;
              stop_pair_cg.sample(last_level[s], fb_stop_level(t.ctl));
            end
            if (is_coord_src(s) && t.ctl == CTL_DATA && t.data == 32'hFFFF_FFFF) max_crd = 1'b1;
            last_stop[s]  = fb_is_stop(t.ctl);
            last_level[s] = fb_stop_level(t.ctl);
            if (s >= SRC_ISECT && s < SRC_REPEAT && (s - SRC_ISECT) % 3 != 0 && t.ctl == CTL_EMPTY) begin
              if (!union_empty[(s-SRC_ISECT)/3][(s-SRC_ISECT)%3-1]) union_cg.sample((s - SRC_ISECT) % 3 - 1, 0);
              union_empty[(s-SRC_ISECT)/3][(s-SRC_ISECT)%3-1] = 1;
            end
          end
        end
      end

      // destinations
      if (dst_fire != '0) begin
        for (int d = 0; d < XBAR_DSTS; d++) begin
          if (dst_fire[d]) begin
            automatic fb_input_kind_e kind = input_kind(d);
            if (!token_seen[kind][dst_token_o[d].ctl]) begin
              token_seen[kind][dst_token_o[d].ctl] = 1;
              token_in_cg.sample(kind, dst_token_o[d].ctl);
            end
            if (d >= DST_ISECT && d < DST_REPEAT && (d - DST_ISECT) % 2 == 0) begin
              automatic int u = (d - DST_ISECT) / 4;
              automatic int side = ((d - DST_ISECT) % 4) / 2;
              if (dst_token_o[d].ctl == CTL_DATA) union_crd[u][side]++;
              if (dst_token_o[d].ctl == CTL_DONE) union_done[u][side] = 1;
            end
          end
        end
      end

      // fork branches held with ready low
      if (dst_stall != '0 || stalls_open) begin
        stalls_open = 0;
        for (int d = 0; d < XBAR_DSTS; d++) begin
          if (dst_stall[d]) begin
            stall_run[d]++;
            stalls_open = 1;
          end else if (stall_run[d] > 0) begin
            if (sel_i[d] < XBAR_SRCS) fork_cg.sample(branches[sel_i[d]], stall_run[d]);
            stall_run[d] = 0;
          end
        end
      end
    end
  end

  `FB_COVER(crd_ffffffff, max_crd)

  // a destination register holding a token that its input does not take
  `FB_COVER(xbar_stage_full, (dst_valid_o & ~dst_ready_i) != '0)

endmodule
