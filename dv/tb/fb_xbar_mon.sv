`timescale 1ns / 1ps

`include "fb_assert.svh"

module fb_xbar_mon
  import fb_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  flush_i,
  input logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0]  sel_i,
  input logic [XBAR_SRCS-1:0]                  src_valid_i,
  input fb_token_t [XBAR_SRCS-1:0]             src_token_i,
  input logic [XBAR_SRCS-1:0]                  src_ready_o,
  input logic [XBAR_DSTS-1:0]                  dst_valid_o,
  input fb_token_t [XBAR_DSTS-1:0]             dst_token_o,
  input logic [XBAR_DSTS-1:0]                  dst_ready_i
);

  // sources whose first output carries coordinates
  function automatic logic is_coord_src(int unsigned s);
    return s inside {SRC_SCANNER + 0, SRC_SCANNER + 2, SRC_SCANNER + 4, SRC_SCANNER + 6,
                     SRC_ISECT + 0, SRC_ISECT + 3, SRC_DROP + 0, SRC_DROP + 1};
  endfunction

  // scanners pass coordinates from memory unchecked, and the dropper keeps its inputs' order,
  // so their order holds only for well-formed tensors and is left to the first unit that checks it
  function automatic logic is_ordered_src(int unsigned s);
    return s inside {SRC_ISECT + 0, SRC_ISECT + 3};
  endfunction

  logic [XBAR_SRCS-1:0] src_coord;
  logic [XBAR_SRCS-1:0] src_ordered;
  logic [XBAR_DSTS-1:0] dst_coord;
  logic [XBAR_DSTS-1:0] dst_ordered;

  always_comb begin
    for (int s = 0; s < XBAR_SRCS; s++) begin
      src_coord[s] = is_coord_src(s);
      src_ordered[s] = is_ordered_src(s);
    end
    for (int d = 0; d < XBAR_DSTS; d++) begin
      dst_coord[d] = (sel_i[d] < XBAR_SRCS) ? is_coord_src(sel_i[d]) : 1'b0;
      dst_ordered[d] = (sel_i[d] < XBAR_SRCS) ? is_ordered_src(sel_i[d]) : 1'b0;
    end
  end

  for (genvar s = 0; s < XBAR_SRCS; s++) begin : g_src
    fb_stream_mon u_mon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .coord_i(src_coord[s]),
      .order_i(src_ordered[s]),
      .valid_i(src_valid_i[s]),
      .ready_i(src_ready_o[s]),
      .token_i(src_token_i[s])
    );
  end

  for (genvar d = 0; d < XBAR_DSTS; d++) begin : g_dst
    fb_stream_mon u_mon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .coord_i(dst_coord[d]),
      .order_i(dst_ordered[d]),
      .valid_i(dst_valid_o[d]),
      .ready_i(dst_ready_i[d]),
      .token_i(dst_token_o[d])
    );
  end

  // every token offered by a source reaches each of its destinations once and in order
  fb_token_t   expect_q[XBAR_DSTS][$];
  logic [XBAR_SRCS-1:0] offered_q;
  logic        lost_or_extra;
  bit          trace = $test$plusargs("xbar_trace");
  int unsigned moved;
  int unsigned left_at_flush;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (expect_q[d]) expect_q[d].delete();
      offered_q <= '0;
      lost_or_extra <= 1'b0;
    end else if (flush_i) begin
      foreach (expect_q[d]) begin
        left_at_flush += expect_q[d].size();
        expect_q[d].delete();
      end
      offered_q <= '0;
      lost_or_extra <= 1'b0;
    end else begin
      automatic logic bad = 1'b0;
      // one pass over the destinations, since each names its source
      for (int d = 0; d < XBAR_DSTS; d++) begin
        automatic int unsigned s = int'(sel_i[d]);
        if (s < XBAR_SRCS && src_valid_i[s] && !offered_q[s]) expect_q[d].push_back(src_token_i[s]);
      end
      offered_q <= src_valid_i & ~src_ready_o;
      if (trace) begin
        for (int s = 0; s < XBAR_SRCS; s++) begin
          if (src_valid_i[s] && src_ready_o[s]) begin
            $display("%m: %0t src %0d ctl %0d data %h", $time, s, src_token_i[s].ctl, src_token_i[s].data);
          end
        end
      end
      for (int d = 0; d < XBAR_DSTS; d++) begin
        if (dst_valid_o[d] && dst_ready_i[d]) begin
          moved++;
          if (expect_q[d].size() == 0) begin
            bad = 1'b1;
            $error("%m: destination %0d delivered %h with nothing offered", d, dst_token_o[d]);
          end else begin
            automatic fb_token_t t = expect_q[d].pop_front();
            if (t != dst_token_o[d]) begin
              bad = 1'b1;
              $error("%m: destination %0d delivered %h, expected %h", d, dst_token_o[d], t);
            end
          end
        end
      end
      lost_or_extra <= bad;
    end
  end

  // longest wait of a fork source, and the tokens its other branches delivered meanwhile
  longint unsigned wait_run[XBAR_SRCS];
  longint unsigned wait_moves[XBAR_SRCS];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      foreach (wait_run[s]) begin
        wait_run[s] = 0;
        wait_moves[s] = 0;
      end
    end else begin
      automatic int branches[XBAR_SRCS];
      automatic bit stalled[XBAR_SRCS];
      automatic int moves[XBAR_SRCS];
      for (int s = 0; s < XBAR_SRCS; s++) begin
        branches[s] = 0;
        stalled[s] = 1'b0;
        moves[s] = 0;
      end
      for (int d = 0; d < XBAR_DSTS; d++) begin
        automatic int unsigned s = int'(sel_i[d]);
        if (s < XBAR_SRCS) begin
          branches[s]++;
          if (dst_valid_o[d] && !dst_ready_i[d]) stalled[s] = 1'b1;
          if (dst_valid_o[d] && dst_ready_i[d]) moves[s]++;
        end
      end
      for (int s = 0; s < XBAR_SRCS; s++) begin
        if (branches[s] >= 2 && src_valid_i[s] && !src_ready_o[s]) begin
          wait_run[s]++;
          if (stalled[s]) wait_moves[s] += moves[s];
          if (wait_run[s] > fb_tb_pkg::fork_wait_max) begin
            fb_tb_pkg::fork_wait_max = wait_run[s];
            fb_tb_pkg::fork_wait_drained = wait_moves[s];
          end
        end else begin
          wait_run[s] = 0;
          wait_moves[s] = 0;
        end
      end
    end
  end

  // tokens that left the ring at this cluster
  always @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
      for (int l = 0; l < RING_LANES; l++) begin
        if (src_valid_i[SRC_RING+l] && src_ready_o[SRC_RING+l]) fb_tb_pkg::ring_tokens++;
      end
    end
  end

  // cycles in which any destination of any crossbar took a token
  always @(posedge clk_i) begin
    if (rst_ni && |(dst_valid_o & dst_ready_i)) fb_tb_pkg::xbar_moves++;
  end

  // the cluster from the generate index in the instance path (g_cluster[c]), or -1
  int   cluster = -1;
  logic flush_q;

  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 10 < path.len(); i++) begin
      if (path.substr(i, i + 9) == "g_cluster[") begin
        cluster = path.substr(i + 10, i + 10).atoi();
        break;
      end
    end
    if (cluster >= 0 && cluster < NUM_CLUSTERS) fb_tb_pkg::xbar_mons_placed++;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
      if (cluster >= 0 && cluster < NUM_CLUSTERS) begin
        if (|(dst_valid_o & dst_ready_i)) fb_tb_pkg::xbar_moves_cluster[cluster]++;
        if (flush_i && !flush_q) fb_tb_pkg::xbar_flushes_cluster[cluster]++;
      end
    end
  end

  `FB_ASSERT(xbar_no_token_lost_or_duplicated, !lost_or_extra)

endmodule
