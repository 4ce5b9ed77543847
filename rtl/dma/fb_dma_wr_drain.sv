`include "fb_assert.svh"

module fb_dma_wr_drain
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            take_i,
    input  fb_dma_drain_entry_t             entry_i,
    output logic                            room_o,
    output fb_tile_pop_t                    drain_o,
    input  logic                            credit_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a pop never reports an error
    input  fb_tile_rsp_t                    drain_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            beat_valid_o,
    output fb_dma_stage_beat_t              beat_o,
    input  logic                            beat_take_i,
    input  logic                            discard_i,
    input  logic                [JOB_W-1:0] discard_job_i
);

  localparam int unsigned QUEUE_W = $clog2(DRAIN_QUEUE);
  localparam int unsigned QUEUE_COUNT_W = $clog2(DRAIN_QUEUE + 1);
  localparam int unsigned QUIET_W = $clog2(DRAIN_QUIET_CYCLES + 1);
  localparam int unsigned SLOT_W = $clog2(DRAIN_BEATS);
  localparam int unsigned SLOT_COUNT_W = $clog2(DRAIN_BEATS + 1);
  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_BEAT);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(DRAIN_BEATS - 1);
  localparam logic [TILE_CREDIT_W-1:0] FULL_CREDIT = TILE_CREDIT_W'(TILE_PORT_DEPTH);

  // burst queue, walked by the pop side and then by the response side
  fb_dma_drain_entry_t [DRAIN_QUEUE-1:0] entry_q;
  logic [QUEUE_W-1:0] tail_q;
  logic [QUEUE_W-1:0] pop_ptr_q;
  logic [QUEUE_W-1:0] rsp_ptr_q;
  logic [QUEUE_COUNT_W-1:0] queued_q;
  logic [QUEUE_COUNT_W-1:0] unpopped_q;
  logic [BURST_WORD_W-1:0] popped_q;
  logic [BURST_WORD_W-1:0] received_q;
  logic [JOB_W-1:0] job_q;
  logic [QUIET_W-1:0] quiet_q;

  // tile port: pops sent against credits, words taken into a register first
  logic [TILE_CREDIT_W-1:0] credit_q;
  logic [TILE_CREDIT_W-1:0] credit_d;
  logic [TILE_CREDIT_W-1:0] credit_kept;
  logic [TILE_CREDIT_W-1:0] credit_back;
  // The port is held inverted, so that the registers' inverting outputs drive the tile's pins with
  // no gate behind them. Reset sets every bit, which is an idle port.
  fb_tile_pop_t port_n_q;
  logic rsp_valid_q;
  logic [WORD_W-1:0] rsp_rdata_q;

  // two beat registers, filled and emptied in turn
  logic [DRAIN_BEATS-1:0][AXI_DATA_W-1:0] beat_data_q;
  fb_dma_stage_beat_t [DRAIN_BEATS-1:0] beat_meta_q;
  logic [DRAIN_BEATS-1:0] beat_full_q;
  logic [SLOT_W-1:0] fill_slot_q;
  logic [SLOT_W-1:0] out_slot_q;
  logic [SLOT_COUNT_W-1:0] reserved_q;

  logic kill;
  logic quiet;
  logic starts_beat;
  logic pop;
  logic pop_last;
  logic word;
  logic word_last;
  logic beat_done;
  logic [WORD_SEL_W-1:0] word_lane;

  assign kill = discard_i && (job_q == discard_job_i) && ((queued_q != '0) || (beat_full_q != '0));
  assign quiet = quiet_q != '0;

  assign room_o = (queued_q != QUEUE_COUNT_W'(DRAIN_QUEUE)) && !quiet;

  // pops; one that starts a beat needs a free beat register
  assign starts_beat = popped_q[WORD_SEL_W-1:0] == '0;

  assign pop = (unpopped_q != '0) && !quiet && (credit_q != '0) &&
      (!starts_beat || (reserved_q != SLOT_COUNT_W'(DRAIN_BEATS)));
  assign pop_last = (popped_q + 1'b1) == entry_q[pop_ptr_q].words;

  // the returned credit only selects, so no adder follows the port
  assign credit_kept = pop ? credit_q - 1'b1 : credit_q;
  assign credit_back = pop ? credit_q : credit_q + 1'b1;
  assign credit_d = credit_i ? credit_back : credit_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= FULL_CREDIT;
      port_n_q <= '1;
      rsp_valid_q <= 1'b0;
    end else begin
      // the tile's flush in this cycle drops the queued pops and their credits
      credit_q <= kill ? FULL_CREDIT : credit_d;
      port_n_q.valid <= !(pop && !kill);
      if (pop) begin
        port_n_q.region <= ~entry_q[pop_ptr_q].region;
        port_n_q.job <= ~entry_q[pop_ptr_q].job;
      end
      rsp_valid_q <= drain_rsp_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_rdata_q <= drain_rsp_i.rdata;
  end

  assign drain_o = ~port_n_q;

  // responses
  assign word = rsp_valid_q && !quiet && (queued_q != '0);
  assign word_last = (received_q + 1'b1) == entry_q[rsp_ptr_q].words;
  assign word_lane = received_q[WORD_SEL_W-1:0];
  assign beat_done = word && (word_last || (word_lane == WORD_SEL_W'(WORDS_PER_BEAT - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      tail_q <= '0;
      pop_ptr_q <= '0;
      rsp_ptr_q <= '0;
      queued_q <= '0;
      unpopped_q <= '0;
      popped_q <= '0;
      received_q <= '0;
      job_q <= '0;
      quiet_q <= '0;
    end else if (kill) begin
      // pops granted before the flush may still answer, so the engine ignores its tile a while
      tail_q <= '0;
      pop_ptr_q <= '0;
      rsp_ptr_q <= '0;
      queued_q <= '0;
      unpopped_q <= '0;
      popped_q <= '0;
      received_q <= '0;
      quiet_q <= QUIET_W'(DRAIN_QUIET_CYCLES);
    end else begin
      if (quiet) begin
        quiet_q <= quiet_q - 1'b1;
      end

      if (take_i) begin
        entry_q[tail_q] <= entry_i;
        tail_q <= tail_q + 1'b1;
        job_q <= entry_i.job;
      end
      queued_q   <= queued_q + QUEUE_COUNT_W'(take_i) - QUEUE_COUNT_W'(word && word_last);
      unpopped_q <= unpopped_q + QUEUE_COUNT_W'(take_i) - QUEUE_COUNT_W'(pop && pop_last);

      if (pop) begin
        popped_q <= pop_last ? '0 : popped_q + 1'b1;
        if (pop_last) begin
          pop_ptr_q <= pop_ptr_q + 1'b1;
        end
      end

      if (word) begin
        received_q <= word_last ? '0 : received_q + 1'b1;
        if (word_last) begin
          rsp_ptr_q <= rsp_ptr_q + 1'b1;
        end
      end
    end
  end

  // beat assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_meta_q <= '0;
      beat_full_q <= '0;
      fill_slot_q <= '0;
      out_slot_q  <= '0;
      reserved_q  <= '0;
    end else if (kill) begin
      beat_full_q <= '0;
      fill_slot_q <= '0;
      out_slot_q  <= '0;
      reserved_q  <= '0;
    end else begin
      reserved_q <= reserved_q + SLOT_COUNT_W'(pop && starts_beat) - SLOT_COUNT_W'(beat_take_i);
      if (beat_take_i) begin
        beat_full_q[out_slot_q] <= 1'b0;
        out_slot_q <= (out_slot_q == LAST_SLOT) ? '0 : out_slot_q + 1'b1;
      end
      if (word) begin
        beat_meta_q[fill_slot_q].cls <= entry_q[rsp_ptr_q].cls;
        beat_meta_q[fill_slot_q].buffer <= entry_q[rsp_ptr_q].buffer;
        beat_meta_q[fill_slot_q].beat <= received_q[BURST_WORD_W-2:WORD_SEL_W];
        beat_meta_q[fill_slot_q].last <= word_last;
        beat_meta_q[fill_slot_q].job <= entry_q[rsp_ptr_q].job;
      end
      if (beat_done) begin
        beat_full_q[fill_slot_q] <= 1'b1;
        fill_slot_q <= (fill_slot_q == LAST_SLOT) ? '0 : fill_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word) begin
      beat_data_q[fill_slot_q][word_lane*WORD_W+:WORD_W] <= rsp_rdata_q;
    end
  end

  // three slots behind a two-bit pointer, which never passes the last one
  always_comb begin
    beat_valid_o = 1'b0;
    beat_o = '0;
    if (out_slot_q <= LAST_SLOT) begin
      beat_valid_o = beat_full_q[out_slot_q];
      beat_o = beat_meta_q[out_slot_q];
      beat_o.data = beat_data_q[out_slot_q];
    end
  end

  `FB_ASSERT(take_with_room, take_i |-> room_o && !kill)
  `FB_ASSERT(take_nonempty, take_i |-> entry_i.words != '0)
  `FB_ASSERT(take_one_job, take_i && (queued_q != '0) |-> entry_i.job == job_q)
  `FB_ASSERT(word_expected, rsp_valid_q && !quiet |-> queued_q != '0)
  `FB_ASSERT(beat_take_full, beat_take_i |-> beat_valid_o)
  `FB_ASSERT(reserved_bounded, pop && starts_beat |-> reserved_q < SLOT_COUNT_W'(DRAIN_BEATS))
  `FB_ASSERT(word_has_slot, word |-> !beat_full_q[fill_slot_q])
  `FB_ASSERT(credit_bounded, credit_q <= FULL_CREDIT)
  `FB_ASSERT(credit_not_over, credit_i && !kill |-> credit_q != FULL_CREDIT)
  `FB_ASSERT(kill_restores_credit, kill |=> credit_q == FULL_CREDIT && !drain_o.valid)
  `FB_ASSERT(idle_credit_whole, queued_q == '0 |-> credit_q == FULL_CREDIT)
  `FB_ASSERT(slot_in_range, fill_slot_q <= LAST_SLOT && out_slot_q <= LAST_SLOT)
  `FB_ASSERT_KNOWN(credit_known, credit_i)

endmodule
