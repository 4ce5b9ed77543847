`include "fb_assert.svh"

module fb_dma_fill
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               flush_i,
    input  logic               push_i,
    input  fb_dma_fill_entry_t entry_i,
    output logic               pop_o,
    output fb_tile_fill_t      fill_o,
    input  logic               credit_i
);

  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_BEAT);
  localparam logic [WORD_SEL_W-1:0] LAST_WORD = WORD_SEL_W'(WORDS_PER_BEAT - 1);
  localparam logic [TILE_CREDIT_W-1:0] FULL_CREDIT = TILE_CREDIT_W'(TILE_PORT_DEPTH);

  logic push_ready;
  logic head_valid;
  fb_dma_fill_entry_t head;
  logic head_pop;
  logic send;
  logic [WORD_SEL_W-1:0] word_q;
  logic [WORD_SEL_W-1:0] word_d;
  logic [TILE_CREDIT_W-1:0] credit_q;
  logic [TILE_CREDIT_W-1:0] credit_d;
  logic [TILE_CREDIT_W-1:0] credit_kept;
  logic [TILE_CREDIT_W-1:0] credit_back;
  // The port is held inverted, so that the registers' inverting outputs drive the tile's pins with
  // no gate behind them. Reset sets every bit, which is an idle port.
  fb_tile_fill_t port_n_q;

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

  // one word a cycle against the tile queue's credits, lowest word first
  assign send = head_valid && (credit_q != '0) && !flush_i;
  assign head_pop = send && (word_q == LAST_WORD);

  always_comb begin
    word_d = word_q;
    if (send) begin
      word_d = word_q + 1'b1;
    end
    if (flush_i) begin
      word_d = '0;
    end
  end

  // the returned credit only selects, so no adder follows the port
  assign credit_kept = send ? credit_q - 1'b1 : credit_q;
  assign credit_back = send ? credit_q : credit_q + 1'b1;

  always_comb begin
    credit_d = credit_i ? credit_back : credit_kept;
    if (flush_i) begin
      credit_d = FULL_CREDIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q   <= '0;
      credit_q <= FULL_CREDIT;
      port_n_q <= '1;
    end else begin
      word_q <= word_d;
      credit_q <= credit_d;
      port_n_q.valid <= !send;
      if (send) begin
        port_n_q.region <= ~head.region;
        port_n_q.wdata <= ~head.data[word_q*WORD_W+:WORD_W];
        port_n_q.job <= ~head.job;
      end
    end
  end

  assign fill_o = ~port_n_q;
  assign pop_o  = head_pop;

  `FB_ASSERT(push_has_room, push_i |-> push_ready)
  `FB_ASSERT(credit_bounded, credit_q <= FULL_CREDIT)
  `FB_ASSERT(credit_not_over, credit_i && !flush_i |-> credit_q != FULL_CREDIT)
  `FB_ASSERT(flush_restores_credit, flush_i |=> credit_q == FULL_CREDIT && !fill_o.valid)
  `FB_ASSERT_KNOWN(credit_known, credit_i)

endmodule
