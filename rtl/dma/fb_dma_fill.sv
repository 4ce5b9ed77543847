`include "fb_assert.svh"

module fb_dma_fill
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               push_i,
    input  fb_dma_fill_entry_t entry_i,
    output logic               pop_o,
    output fb_tile_req_t       fill_req_o,
    input  logic               fill_gnt_i
);

  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_BEAT);
  localparam logic [WORD_SEL_W-1:0] LAST_WORD = WORD_SEL_W'(WORDS_PER_BEAT - 1);

  logic push_ready;
  logic head_valid;
  fb_dma_fill_entry_t head;
  logic head_pop;
  logic [WORD_SEL_W-1:0] word_q;
  logic [WORD_SEL_W-1:0] word_d;

  fb_fifo #(
      .WIDTH($bits(fb_dma_fill_entry_t)),
      .DEPTH(FILL_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push_i),
      .in_data_i  (entry_i),
      .in_ready_o (push_ready),
      .out_valid_o(head_valid),
      .out_data_o (head),
      .out_ready_i(head_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // credits track the queue level
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // four appends per beat, lowest word first
  assign head_pop = head_valid && fill_gnt_i && (word_q == LAST_WORD) && !flush_i;

  always_comb begin
    word_d = word_q;
    if (head_valid && fill_gnt_i) begin
      word_d = word_q + 1'b1;
    end
    if (flush_i) begin
      word_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= word_d;
    end
  end

  always_comb begin
    fill_req_o = '0;
    fill_req_o.valid = head_valid;
    fill_req_o.op = TILE_APPEND;
    fill_req_o.region = head.region;
    fill_req_o.wdata = head.data[word_q*WORD_W+:WORD_W];
    fill_req_o.job = head.job;
  end

  assign pop_o = head_pop;

  `FB_ASSERT(push_has_room, push_i |-> push_ready)
  `FB_ASSERT(grant_requested, fill_gnt_i |-> head_valid)
  `FB_ASSERT(request_held,
             fill_req_o.valid && !fill_gnt_i && !flush_i |=> fill_req_o.valid && $stable(fill_req_o
                                                                                            ))

endmodule
