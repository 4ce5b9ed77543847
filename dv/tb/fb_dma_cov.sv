`timescale 1ns / 1ps

`include "fb_assert.svh"

// read tags held at the DMA's tag table, counted from each burst's allocation to its last beat
// received, which is a lower bound on the tags a stream or class holds
module fb_dma_tags_cov
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input fb_dma_alloc_t             alloc_i,
    input logic                      rx_valid_i,
    input logic          [TAG_W-1:0] rx_tag_i,
    input logic                      rx_last_i
);

  covergroup cg_tag_cap with function sample (int kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {bins stream_at_cap = {0}; bins normal_at_cap = {1}; bins urgent_at_cap = {2};}
  endgroup

  cg_tag_cap   cap_cg = new();
  bit          tag_held       [NUM_TAGS];
  int unsigned tag_stream     [NUM_TAGS];
  bit          tag_class      [NUM_TAGS];
  int unsigned stream_held    [int unsigned];
  int unsigned class_held     [       2];
  bit          cap_seen       [       3];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (tag_held[t]) tag_held[t] = 0;
      stream_held.delete();
      class_held = '{0, 0};
    end else begin
      if (rx_valid_i && rx_last_i && tag_held[rx_tag_i]) begin
        tag_held[rx_tag_i] = 0;
        class_held[tag_class[rx_tag_i]]--;
        if (stream_held.exists(tag_stream[rx_tag_i])) stream_held[tag_stream[rx_tag_i]]--;
      end
      if (alloc_i.valid) begin
        automatic int unsigned s = int'(alloc_i.stream);
        if (tag_held[alloc_i.tag]) begin
          class_held[tag_class[alloc_i.tag]]--;
          if (stream_held.exists(tag_stream[alloc_i.tag])) stream_held[tag_stream[alloc_i.tag]]--;
        end
        tag_held[alloc_i.tag]   = 1;
        tag_class[alloc_i.tag]  = alloc_i.cls == CLASS_URGENT;
        tag_stream[alloc_i.tag] = alloc_i.command ? 32'hFFFF : s;
        class_held[alloc_i.cls==CLASS_URGENT]++;
        if (!alloc_i.command) begin
          if (!stream_held.exists(s)) stream_held[s] = 0;
          stream_held[s]++;
          if (stream_held[s] >= STREAM_TAG_CAP && !cap_seen[0]) begin
            cap_seen[0] = 1;
            cap_cg.sample(0);
          end
        end
        for (int c = 0; c < 2; c++) begin
          if (class_held[c] >= CLASS_TAG_CAP && !cap_seen[1+c]) begin
            cap_seen[1+c] = 1;
            cap_cg.sample(1 + c);
          end
        end
      end
    end
  end

endmodule

// R beats held off by the reorder buffer
module fb_dma_rob_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic r_valid_i,
    input logic r_ready_o
);

  `FB_COVER(rob_holds_r, r_valid_i && !r_ready_o)

endmodule

// a write burst offered while both staging buffers are taken
module fb_dma_stage_cov
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input fb_dma_wr_burst_t burst_i,
    input logic             burst_ready_o
);

  `FB_COVER(write_buffers_full, burst_i.valid && !burst_ready_o)

endmodule
