`include "fb_assert.svh"

module fb_writer_mask
  import fb_pkg::*;
(
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              flush_i,
    input  logic [DATA_W-1:0] dim_i,
    input  logic              crd_i,
    input  logic              stop_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic              advance_i,
    output logic              append_o,
    output logic              finish_o,
    output logic [WORD_W-1:0] word_o
);

  localparam int unsigned BIT_W = $clog2(BV_WORD_BITS);
  localparam int unsigned INDEX_W = $clog2(BV_DIM_MAX / BV_WORD_BITS);
  localparam int unsigned CRD_WORD_W = DATA_W - BIT_W;

  logic [WORD_W-1:0] word_q;
  logic [WORD_W-1:0] word_d;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_d;
  logic [INDEX_W-1:0] last_index_q;
  logic [CRD_WORD_W-1:0] crd_word;
  logic [WORD_W-1:0] crd_bit;
  logic in_word;
  logic next_word;
  logic last_word;

  // DIM is held for the job, so W - 1 is taken a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_index_q <= '0;
    end else begin
      last_index_q <= INDEX_W'((dim_i - 1'b1) >> BIT_W);
    end
  end

  // word indexes, not coordinates, are compared
  assign crd_word = data_i[DATA_W-1:BIT_W];
  assign crd_bit = WORD_W'(1) << data_i[BIT_W-1:0];
  assign in_word = crd_word == CRD_WORD_W'(index_q);
  assign next_word = crd_word == CRD_WORD_W'(index_q) + 1'b1;
  assign last_word = index_q == last_index_q;

  assign append_o = (crd_i && !in_word) || stop_i;
  assign finish_o = crd_i ? (in_word || next_word) : (!stop_i || last_word);
  assign word_o = word_q;

  always_comb begin
    word_d  = word_q;
    index_d = index_q;
    if (advance_i) begin
      if (append_o) begin
        word_d  = '0;
        index_d = (stop_i && last_word) ? '0 : index_q + 1'b1;
      end
      if (crd_i && finish_o) begin
        word_d |= crd_bit;
      end
    end
    if (flush_i) begin
      word_d  = '0;
      index_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      index_q <= '0;
    end else begin
      word_q  <= word_d;
      index_q <= index_d;
    end
  end

  `FB_ASSERT(one_token_kind, !(crd_i && stop_i))
  `FB_ASSERT(index_within_level, index_q <= last_index_q || !(crd_i || stop_i))

endmodule
